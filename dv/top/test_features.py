"""Exclusives, atomics, stashing, partitions, ECC, maintenance and way power."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


def later(feature):
    return pytest.mark.xfail(reason=f"feature not built yet: {feature}", strict=False)


@later("exclusive monitors")
def test_exclusive_pairs():
    run_top("cocotb_features", "exclusive_pairs", "layout")


@later("exclusive monitors")
def test_exclusive_race():
    run_top("cocotb_features", "exclusive_race", "layout")


@later("far atomics")
def test_atomics_every_operation():
    run_top("cocotb_features", "atomics_every_operation", "layout")


@later("far atomics")
def test_atomics_racing_adds():
    run_top("cocotb_features", "atomics_racing_adds", "layout")


@later("far atomics")
def test_atomics_malformed():
    run_top("cocotb_features", "atomics_malformed", "layout")


@later("atomics, exclusives and maintenance")
def test_atomics_and_exclusives_racing_range_flush():
    run_top("cocotb_features", "atomics_and_exclusives_racing_range_flush", "layout")


@later("stashing and partition monitors")
def test_stash_allocation_and_quota():
    run_top("cocotb_features", "stash_allocation_and_quota", "layout")


@later("stashing")
def test_stash_to_pending_miss_with_secondaries():
    run_top("cocotb_features", "stash_to_pending_miss_with_secondaries", "layout")


@later("partition quotas and monitors")
def test_partition_quota_and_counters():
    run_top("cocotb_features", "partition_quota_and_counters", "layout")


@later("partition quotas and monitors")
def test_quota_back_to_back():
    run_top("cocotb_features", "quota_back_to_back", "layout")


@later("partition quotas, way masks and monitors")
def test_quota_shrink_mask_move():
    run_top("cocotb_features", "quota_shrink_mask_move", "layout")


@later("partition way masks")
def test_partition_mask_shrunk_under_traffic():
    run_top("cocotb_features", "partition_mask_shrunk_under_traffic", "layout")


@later("bandwidth regulators")
def test_regulator_isolation():
    run_top("cocotb_features", "regulator_isolation", "layout")


@later("partition way masks and monitors")
def test_partition_isolation():
    run_top("cocotb_features", "partition_isolation", "layout")


@later("ECC injection")
def test_partial_write_uncorrectable():
    run_top("cocotb_features", "partial_write_uncorrectable", "layout")


@later("ECC injection")
def test_evicted_uncorrectable_granule():
    run_top("cocotb_features", "evicted_uncorrectable_granule", "layout")


@later("ECC injection")
def test_tag_double_pending():
    run_top("cocotb_features", "tag_double_pending", "layout")


@later("ECC injection")
def test_tag_single_hit_way_during_fill():
    run_top("cocotb_features", "tag_single_hit_way_during_fill", "layout")


@later("scrubber")
def test_ecc_scrubber_corrects():
    run_top("cocotb_features", "ecc_scrubber_corrects", "layout")


@later("maintenance commands")
def test_clean_with_backpressure():
    run_top("cocotb_features", "clean_with_backpressure", "layout")


@later("maintenance commands")
def test_maint_invalidate_drops_dirty_lines():
    run_top("cocotb_features", "maint_invalidate_drops_dirty_lines", "layout")


@later("maintenance commands")
def test_maint_under_traffic():
    run_top("cocotb_features", "maint_under_traffic", "layout")


@later("way power-down")
def test_power_down_under_traffic():
    run_top("cocotb_features", "power_down_under_traffic", "layout")
