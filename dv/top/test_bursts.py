"""Burst shapes, strobes, same-ID order and the errors answered at the port."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top


@pytest.mark.parametrize("case", [
    "bursts_every_shape",
    "bursts_strobes",
    "bursts_same_id_across_slices",
    "bursts_wrap_split_behind_read",
    "bursts_port_errors",
])
def test_bursts(case):
    run_top("cocotb_bursts", case, "layout")


@pytest.mark.full
def test_bursts_same_id_across_slices_full():
    run_top("cocotb_bursts", "bursts_same_id_across_slices", "full")
