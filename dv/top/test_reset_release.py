"""APB accesses set up in the first cycles after the release of rst_ni."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


@pytest.mark.parametrize("edge", [1, 2, 3])
def test_apb_access_at_reset_release(edge):
    run_top("cocotb_reset_release", f"apb_access_at_reset_release_edge{edge}", "layout")
