"""Exclusive monitor rules and way power changes under traffic from every port."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


def test_exclusive_read_sets_monitor():
    run_top("cocotb_exclusive", "exclusive_read_sets_monitor", "layout")


def test_exclusive_read_failed_fill_sets_no_monitor():
    run_top("cocotb_exclusive", "exclusive_read_failed_fill_sets_no_monitor", "layout")


def test_exclusive_cleared_by_performed_access():
    run_top("cocotb_exclusive", "exclusive_cleared_by_performed_access", "layout")


def test_exclusive_failed_write_clears_nothing():
    run_top("cocotb_exclusive", "exclusive_failed_write_clears_nothing", "layout")


def test_exclusive_tag_rejected_write_clears_nothing():
    run_top("cocotb_exclusive", "exclusive_tag_rejected_write_clears_nothing", "layout")


def test_exclusive_write_merged_into_failed_fill_clears_nothing():
    run_top("cocotb_exclusive", "exclusive_write_merged_into_failed_fill_clears_nothing", "layout")


def test_exclusive_least_recently_set_replaced():
    run_top("cocotb_exclusive", "exclusive_least_recently_set_replaced", "layout")


def test_exclusive_pair_in_two_slices():
    run_top("cocotb_exclusive", "exclusive_pair_in_two_slices", "layout")


def test_power_way_down_up_every_port():
    run_top("cocotb_exclusive", "power_way_down_up_every_port", "layout")
