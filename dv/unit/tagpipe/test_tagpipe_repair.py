"""Pending-way repair tests on the tag-pipeline testbench."""

import pytest

import kn_sim

SOURCES = (kn_sim.COMMON + kn_sim.read_filelist("rtl/tagpipe.f") + kn_sim.read_filelist("rtl/tagpipe_checkers.f")
           + ["dv/unit/tagpipe/kn_tagpipe_tb.sv"])
NUM_SETS = 16


@pytest.mark.parametrize("testcase", [
    "repair_retire_between_passes",
    "two_lost_ways_occupancy",
    "lost_way_partition_bits_flipped",
    "lost_way_invalid_entry_valid_bit",
    "lost_way_valid_bit_flipped",
    "lost_way_stash_bit_flipped",
    "lost_way_partition_bit_1_flipped",
    "repair_passes_with_event_fifo_full",
    "repair_passes_many_readers",
    "repair_passes_scrub_step",
    "repair_fill_invalidation_beside_pending_way",
])
def test_tagpipe_repair(testcase):
    kn_sim.run(
        "kn_tagpipe_tb",
        SOURCES,
        "cocotb_tagpipe_repair",
        name=f"tagpipe_{NUM_SETS}",
        parameters={"NUM_SETS": NUM_SETS},
        testcase=testcase,
        extra_env={"KN_NUM_SETS": str(NUM_SETS)},
    )
