"""Corner cases of the requirements and the design-review cases seen at the ports."""

import pytest

import kn_cases
from top.runner import run_top

pytestmark = pytest.mark.top


def test_read_miss_of_dirty_victim_in_writeback():
    run_top("cocotb_corner", "read_miss_of_dirty_victim_in_writeback", "layout")


def test_rmw_then_evict():
    run_top("cocotb_corner", "rmw_then_evict", "layout")


def test_read_of_evicted_line_during_w():
    run_top("cocotb_corner", "read_of_evicted_line_during_w", "layout")


def test_partial_writearound_read():
    run_top("cocotb_corner", "partial_writearound_read", "layout")


def test_fill_error_full_secondaries():
    run_top("cocotb_corner", "fill_error_full_secondaries", "layout")


def test_write_miss_fill_error():
    run_top("cocotb_corner", "write_miss_fill_error", "layout")


def test_two_slices_one_port():
    run_top("cocotb_corner", "two_slices_one_port", "layout")


@pytest.mark.full
def test_two_slices_one_port_full():
    run_top("cocotb_corner", "two_slices_one_port", "full")


def test_write_back_buffer_full():
    run_top("cocotb_corner", "write_back_buffer_full", "layout")


def test_replay_backstop_slow_memory():
    run_top("cocotb_corner", "replay_backstop_slow_memory", "layout",
            seed=kn_cases.load("top_replay")["backstop_slow_memory"]["seed"])
