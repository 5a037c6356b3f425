"""Tag-pipeline unit tests."""

import pytest

import kn_cases
import kn_sim

SOURCES = (kn_sim.COMMON + kn_sim.read_filelist("rtl/tagpipe.f") + kn_sim.read_filelist("rtl/tagpipe_checkers.f")
           + ["dv/unit/tagpipe/kn_tagpipe_tb.sv"])
NUM_SETS = kn_cases.load("unit_tagpipe")["sets"]


@pytest.mark.parametrize("testcase", [
    "basic_policy",
    "pairs_same_line_and_set",
    "storm_full_tables",
    "exclusive_two_ports",
    "quota_shrink_and_mask_move",
    "tag_errors_with_fill",
    "tag_error_corrected_ahead_of_lookup",
    "maintenance_and_fill_error",
    "way_power_cycle_under_traffic",
    "inject_request_held",
    "inject_withdrawn",
    "tag_error_events_backpressure",
    "exclusive_read_fill_error",
    "exclusive_write_merged_into_fill",
    "fill_errors_with_mshr_table_full",
    "response_count_raised_without_free",
    "exclusive_deferred_set_then_hit",
    "exclusive_write_across_deferred_update",
    "exclusive_write_beside_deferred_update",
    "tag_errors_two_pending_ways",
    "tag_errors_three_pending_ways",
    "tag_errors_pending_and_lost_ways",
])
def test_tagpipe(testcase):
    kn_sim.run(
        "kn_tagpipe_tb",
        SOURCES,
        "cocotb_tagpipe",
        name=f"tagpipe_{NUM_SETS}",
        parameters={"NUM_SETS": NUM_SETS},
        testcase=testcase,
        extra_env={"KN_NUM_SETS": str(NUM_SETS)},
    )
