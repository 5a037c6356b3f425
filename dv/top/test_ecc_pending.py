"""Tag error on a pending way, then reads of the line."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


@pytest.mark.xfail(reason="known issue: after a double-bit tag error on a pending way whose merged writes "
                          "come from a core and an I/O port, the next read of the line gets SLVERR and "
                          "the merged writes are lost", strict=False)
def test_tag_double_pending_then_read():
    run_top("cocotb_ecc_pending", "tag_double_pending_then_read", "layout")
