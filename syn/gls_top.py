"""Top-level smoke test on the synthesized layout-size kn_top netlist (make gls-top)."""

import json
import os

import kn_sim
from model import LAYOUT

# The netlist with the cell and macro models replaces rtl/kn_top.f; the
# checkers are not bound because the netlist has none of their signals
PACKAGES = ["rtl/common/kn_pkg.sv"]
WRAPPER = "dv/top/kn_tb_top.sv"
TESTCASE = "smoke_every_port_every_slice"


def test_smoke_every_port_every_slice_netlist():
    netlist = os.environ.get("KN_GLS_SOURCES", "").split()
    assert netlist, "KN_GLS_SOURCES names no netlist; run make gls-top"
    out = kn_sim.BUILD / TESTCASE
    out.mkdir(parents=True, exist_ok=True)
    kn_sim.run(
        "kn_tb_top",
        PACKAGES + netlist + [WRAPPER],
        "top.cocotb_smoke",
        name="kn_tb_top_netlist",
        parameters=LAYOUT.parameters(),
        testcase=TESTCASE,
        extra_env={
            "KN_TB_CONFIG": json.dumps(LAYOUT.parameters()),
            "KN_TB_SEED": "1",
            "KN_TB_BUILD": str(out),
            "KN_TB_TEST": TESTCASE,
        },
        # The wrapper's size check is an elaboration $fatal, which Verilator
        # reports as a warning unless told otherwise
        extra_args=[
            "-Werror-USERFATAL",
            "-Wno-lint",
            "-Wno-style",
            "-Wno-MULTIDRIVEN",
            "-Wno-PINMISSING",
            "-Wno-SPECIFYIGN",
        ],
    )
