"""Partition counters of a way invalidated by a double-bit tag error."""

import pytest

import kn_cases
from top.runner import run_top

pytestmark = pytest.mark.top


@pytest.mark.parametrize("case", list(kn_cases.load("top_tag_lost_way")))
def test_tag_lost_way(case):
    run_top("cocotb_tag_lost_way", case, "layout")
