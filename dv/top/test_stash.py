"""Stash quotas at the top level."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


def test_stash_hit_quota_of_line_partition():
    run_top("cocotb_stash", "stash_hit_quota_of_line_partition", "layout")
