"""The regulator's window bound on a stream of misses of one partition."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


def test_regulator_bound_mask_quota_rewrites():
    run_top("cocotb_regulator", "regulator_bound_mask_quota_rewrites", "layout")


def test_regulator_bound_every_window():
    run_top("cocotb_regulator", "regulator_bound_every_window", "layout")
