"""Tag error on a pending way, then reads of the line."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


def test_tag_double_pending_then_read():
    run_top("cocotb_ecc_pending", "tag_double_pending_then_read", "layout")
