"""Unit tests of the slice ingress."""

import pytest

import kn_cases
import kn_sim

CASES = kn_cases.load("unit_ingress")

SOURCES = (["rtl/common/kn_pkg.sv"] + kn_sim.read_filelist("rtl/common.f")
           + kn_sim.read_filelist("rtl/ingress_data.f") + kn_sim.read_filelist("rtl/common_checkers.f")
           + kn_sim.read_filelist("rtl/ingress_data_checkers.f"))

TESTS = ["test_unloaded_and_init", "test_pick_priority", "test_inval_bound", "test_fairness", "test_full_buffers",
         "test_wdb_allocation", "test_maint_share", "test_regulator", "test_regulator_table_writes"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ingress(testcase):
    kn_sim.run(
        "kn_ingress",
        SOURCES,
        "cocotb_ingress",
        name=f"ingress_p{CASES['ports']}",
        parameters={"NUM_PORTS": CASES["ports"], "NUM_CORE_PORTS": CASES["core_ports"]},
        testcase=testcase,
        extra_env={"KN_NUM_PORTS": str(CASES["ports"]), "KN_NUM_CORE_PORTS": str(CASES["core_ports"])},
    )
