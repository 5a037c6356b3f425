"""Unit tests of the register block kn_csr."""

import pytest

import kn_cases
import kn_sim

SOURCES = (
    kn_sim.COMMON + ["rtl/common/kn_fifo.sv", "rtl/common/kn_ram_1r1w.sv"]
    + kn_sim.read_filelist("rtl/csr.f")
    + kn_sim.read_filelist("rtl/csr_checkers.f")
)

# (name, NUM_PORTS, NUM_CORE_PORTS, NUM_SLICES, NUM_SETS)
CONFIGS = [(c["name"], c["ports"], c["core_ports"], c["slices"], c["sets"])
           for c in kn_cases.load("unit_csr")["config"]]

TESTS = [
    "reset_values_and_access",
    "held_until_init",
    "access_at_reset_release",
    "slave_errors",
    "partition_broadcast",
    "injection",
    "inject_during_flip",
    "error_log",
    "interrupts",
    "monitor_read",
    "maintenance",
    "way_power",
]


@pytest.mark.parametrize("config", CONFIGS, ids=[c[0] for c in CONFIGS])
@pytest.mark.parametrize("testcase", TESTS)
def test_csr(config, testcase):
    name, ports, core_ports, slices, sets = config
    kn_sim.run(
        "kn_csr",
        SOURCES,
        "cocotb_csr",
        name=f"csr_{name}",
        parameters={
            "NUM_PORTS": ports,
            "NUM_CORE_PORTS": core_ports,
            "NUM_SLICES": slices,
            "NUM_SETS": sets,
        },
        testcase=testcase,
        extra_env={
            "KN_NUM_PORTS": str(ports),
            "KN_NUM_CORE_PORTS": str(core_ports),
            "KN_NUM_SLICES": str(slices),
            "KN_NUM_SETS": str(sets),
        },
    )
