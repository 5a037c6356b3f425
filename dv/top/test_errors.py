"""Memory errors and reset in mid-traffic."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top

@pytest.mark.parametrize("case", [
    "errors_memory_read",
    "errors_memory_write",
    "errors_reset_mid_traffic",
    "errors_reset_during_init",
])
def test_errors(case):
    run_top("cocotb_errors", case, "layout")


def test_errors_memory_read_logged():
    run_top("cocotb_errors", "errors_memory_read_logged", "layout")


def test_errors_memory_write_logged():
    run_top("cocotb_errors", "errors_memory_write_logged", "layout")
