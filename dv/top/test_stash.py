"""Stash quotas at the top level."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top

STASH_HIT_QUOTA = pytest.mark.xfail(
    strict=True, reason="stash hits checked against the stashing partition's quota")


@STASH_HIT_QUOTA
def test_stash_hit_quota_of_line_partition():
    run_top("cocotb_stash", "stash_hit_quota_of_line_partition", "layout")
