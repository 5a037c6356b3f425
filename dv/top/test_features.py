"""Exclusives, atomics, stashing, partitions, ECC, maintenance and way power."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


def test_exclusive_pairs():
    run_top("cocotb_features", "exclusive_pairs", "layout")


def test_exclusive_race():
    run_top("cocotb_features", "exclusive_race", "layout")


def test_atomics_every_operation():
    run_top("cocotb_features", "atomics_every_operation", "layout")


def test_atomics_racing_adds():
    run_top("cocotb_features", "atomics_racing_adds", "layout")


def test_atomics_malformed():
    run_top("cocotb_features", "atomics_malformed", "layout")


def test_atomics_and_exclusives_racing_range_flush():
    run_top("cocotb_features", "atomics_and_exclusives_racing_range_flush", "layout")


def test_stash_allocation_and_quota():
    run_top("cocotb_features", "stash_allocation_and_quota", "layout")


def test_stash_to_pending_miss_with_secondaries():
    run_top("cocotb_features", "stash_to_pending_miss_with_secondaries", "layout")


def test_partition_quota_and_counters():
    run_top("cocotb_features", "partition_quota_and_counters", "layout")


def test_quota_back_to_back():
    run_top("cocotb_features", "quota_back_to_back", "layout")


def test_quota_shrink_mask_move():
    run_top("cocotb_features", "quota_shrink_mask_move", "layout")


def test_partition_mask_shrunk_under_traffic():
    run_top("cocotb_features", "partition_mask_shrunk_under_traffic", "layout")


def test_regulator_isolation():
    run_top("cocotb_features", "regulator_isolation", "layout")


def test_partition_isolation():
    run_top("cocotb_features", "partition_isolation", "layout")


def test_partial_write_uncorrectable():
    run_top("cocotb_features", "partial_write_uncorrectable", "layout")


def test_evicted_uncorrectable_granule():
    run_top("cocotb_features", "evicted_uncorrectable_granule", "layout")


def test_uncorrectable_line_logged_address():
    run_top("cocotb_features", "uncorrectable_line_logged_address", "layout")


def test_clean_uncorrectable_counted_once():
    run_top("cocotb_features", "clean_uncorrectable_counted_once", "layout")


def test_tag_double_pending():
    run_top("cocotb_features", "tag_double_pending", "layout")


def test_tag_single_hit_way_during_fill():
    run_top("cocotb_features", "tag_single_hit_way_during_fill", "layout")


def test_ecc_scrubber_corrects():
    run_top("cocotb_features", "ecc_scrubber_corrects", "layout")


def test_clean_with_backpressure():
    run_top("cocotb_features", "clean_with_backpressure", "layout")


def test_maint_invalidate_drops_dirty_lines():
    run_top("cocotb_features", "maint_invalidate_drops_dirty_lines", "layout")


def test_maint_under_traffic():
    run_top("cocotb_features", "maint_under_traffic", "layout")


def test_maint_walk_internal_share():
    run_top("cocotb_features", "maint_walk_internal_share", "layout")


def test_power_down_under_traffic():
    run_top("cocotb_features", "power_down_under_traffic", "layout")


def test_atomics_reserved_opcodes():
    run_top("cocotb_features", "atomics_reserved_opcodes", "layout")


def test_regulator_throttles_beside_hits():
    run_top("cocotb_features", "regulator_throttles_beside_hits", "layout")
