"""Maintenance commands and way power changes beside a fast scrubber."""

import pytest

import kn_cases
from top.runner import run_top

pytestmark = pytest.mark.top

POINTS = [name for name in kn_cases.load("top_internal_share") if name.startswith("scrub_")]


@pytest.mark.parametrize("point", POINTS)
def test_walks_beside_scrubber(point):
    run_top("cocotb_internal_share", point, "layout")
