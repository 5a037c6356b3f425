"""Random mixed traffic with backpressure and latency changes."""

import pytest

import kn_cases
from top.runner import run_top

pytestmark = pytest.mark.top

CASES = kn_cases.load("top_random")


@pytest.mark.full
def test_random_hot_lines_full():
    run_top("cocotb_random", "random_hot_lines", "full")


def test_random_hot_lines_layout():
    run_top("cocotb_random", "random_hot_lines", "layout", seed=CASES["hot_lines"]["layout_seed"])


def test_random_long_layout():
    run_top("cocotb_random", "random_long", "layout", seed=CASES["long"]["layout_seed"])


def test_random_ledger_layout():
    run_top("cocotb_random", "random_ledger", "layout", seed=CASES["ledger"]["layout_seed"])
