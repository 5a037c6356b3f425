"""Replay-queue tests on the tag-pipeline testbench."""

import pytest

import kn_cases
import kn_sim

SOURCES = (kn_sim.COMMON + kn_sim.read_filelist("rtl/tagpipe.f") + kn_sim.read_filelist("rtl/tagpipe_checkers.f")
           + ["dv/unit/tagpipe/kn_tagpipe_tb.sv"])
NUM_SETS = kn_cases.load("unit_tagpipe")["sets"]


@pytest.mark.parametrize("testcase", [
    "long_wait_keeps_line_order",
    "mshr_waiter_after_long_wait",
    "backstop_wakes_lost_event",
])
def test_replay_q(testcase):
    kn_sim.run(
        "kn_tagpipe_tb",
        SOURCES,
        "cocotb_replay_q",
        name=f"tagpipe_{NUM_SETS}",
        parameters={"NUM_SETS": NUM_SETS},
        testcase=testcase,
        extra_env={"KN_NUM_SETS": str(NUM_SETS)},
    )


PICK_SOURCES = (kn_sim.COMMON + ["rtl/slice/kn_tagpipe_pkg.sv", "rtl/slice/kn_replay_q.sv",
                                 "rtl/checkers/kn_replay_q_chk.sv", "rtl/checkers/kn_replay_q_binds.sv",
                                 "dv/unit/tagpipe/kn_replay_q_tb.sv"])


def test_replay_pick():
    kn_sim.run("kn_replay_q_tb", PICK_SOURCES, "cocotb_replay_pick", testcase="woken_entry_not_starved")
