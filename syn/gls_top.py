"""Top-level smoke test on the synthesized layout-size kn_top netlist (make gls-top)."""

import json
import os

import kn_sim
from model import LAYOUT

# The gate netlist with the macro models replaces rtl/kn_top.f; the checkers
# are not bound because the netlist has none of their signals
PACKAGES = ["rtl/common/kn_pkg.sv"]
WRAPPER = "dv/top/kn_tb_top.sv"
PUBLIC = "syn/gls/kn_tb_top_public.vlt"
TESTCASE = "smoke_every_port_every_slice"
# C++ files and functions are split at half and a tenth of Verilator's
# default of 20,000 statements, because one compiler run on a large function
# of the gate netlist holds the whole function in memory
OUTPUT_SPLIT = 10000
OUTPUT_SPLIT_CFUNCS = 2000
# Every hierarchical block is verilated in a run of its own, which reads the
# whole netlist and held up to 3.7 GB on the layout-size netlist while the
# first run waited with it in memory (4.1 GB), so the block runs go one at a
# time. Verilator starts them through make with --build-jobs as its job
# limit, whatever --verilate-jobs says, so both are set.
VERILATE_JOBS = 1
# Verilator also concatenates each model's C++ into --build-jobs files unless
# told otherwise, which left every block in two files (38 MB for the largest),
# so grouping is turned off and the split files share the build jobs of the
# runner's make
OUTPUT_GROUPS = 0
# The model is compiled without optimization, which takes about a third of
# the compile time of -Os and runs about four times slower, still minutes for
# this test
COMPILE_FLAGS = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"


def test_smoke_every_port_every_slice_netlist():
    netlist = os.environ.get("KN_GLS_SOURCES", "").split()
    assert netlist, "KN_GLS_SOURCES names no netlist; run make gls-top"
    library = os.environ.get("KN_GLS_LIBRARY", "")
    assert os.path.isdir(library), "KN_GLS_LIBRARY names no folder of netlist modules; run make gls-top"
    out = kn_sim.BUILD / TESTCASE
    out.mkdir(parents=True, exist_ok=True)
    os.environ["MAKEFLAGS"] = COMPILE_FLAGS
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
        # reports as a warning unless told otherwise. The netlist's large
        # modules are built as hierarchical blocks (named in a configuration
        # file among the sources), each optimized and compiled in a run of
        # its own.
        extra_args=[
            "-y",
            library,
            "--build-jobs",
            str(VERILATE_JOBS),
            "--verilate-jobs",
            str(VERILATE_JOBS),
            "--hierarchical-threads",
            str(VERILATE_JOBS),
            "-Werror-USERFATAL",
            "-Wno-lint",
            "-Wno-style",
            "-Wno-MULTIDRIVEN",
            "-Wno-PINMISSING",
            "--no-public-flat-rw",
            kn_sim.source_path(PUBLIC),
            "--hierarchical",
            "--output-split",
            str(OUTPUT_SPLIT),
            "--output-split-cfuncs",
            str(OUTPUT_SPLIT_CFUNCS),
            "--output-groups",
            str(OUTPUT_GROUPS),
        ],
    )
