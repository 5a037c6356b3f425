"""Random mixed traffic with backpressure and latency changes."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


@pytest.mark.full
def test_random_hot_lines_full():
    run_top("cocotb_random", "random_hot_lines", "full")


def test_random_hot_lines_layout():
    run_top("cocotb_random", "random_hot_lines", "layout", seed=2)


def test_random_long_layout():
    run_top("cocotb_random", "random_long", "layout", seed=3)
