"""kn_mshr with kn_mem: one pytest per scenario."""

import pytest

import kn_sim

SOURCES = kn_sim.COMMON + kn_sim.read_filelist("rtl/mshr_mem.f") + kn_sim.read_filelist("rtl/mshr_mem_chk.f") + [
    "dv/unit/mshr_mem/kn_mshr_mem_tb.sv"
]

SCENARIOS = [
    "test_read_miss_dirty_victim",
    "test_forward_during_w",
    "test_write_arounds_then_read",
    "test_fill_error_full_secondaries",
    "test_fill_errors_round_robin",
    "test_secondary_at_fill",
    "test_random_mix",
    "test_reuse_period",
    "test_byte_counters",
    "test_repair_hold",
    "test_repair_hold_reallocated",
    "test_repair_hold_second_pass_no_write",
]


@pytest.mark.parametrize("scenario", SCENARIOS)
def test_mshr_mem(scenario):
    kn_sim.run(
        "kn_mshr_mem_tb",
        SOURCES,
        "cocotb_mshr_mem",
        name="mshr_mem",
        testcase=scenario,
    )
