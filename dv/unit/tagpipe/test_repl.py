"""Partition counter tests on the tag-pipeline testbench."""

import pytest

import kn_cases
import kn_sim

SOURCES = (kn_sim.COMMON + kn_sim.read_filelist("rtl/tagpipe.f") + kn_sim.read_filelist("rtl/tagpipe_checkers.f")
           + ["dv/unit/tagpipe/kn_tagpipe_tb.sv"])
NUM_SETS = kn_cases.load("unit_tagpipe")["sets"]


@pytest.mark.parametrize("testcase", [
    "hit_miss_counts",
    "stash_hits_onto_full_partition",
])
def test_repl(testcase):
    kn_sim.run(
        "kn_tagpipe_tb",
        SOURCES,
        "cocotb_repl",
        name=f"tagpipe_{NUM_SETS}",
        parameters={"NUM_SETS": NUM_SETS},
        testcase=testcase,
        extra_env={"KN_NUM_SETS": str(NUM_SETS)},
    )
