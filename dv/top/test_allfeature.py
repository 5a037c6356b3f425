"""Every feature at once from every port, on fixed seeds."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top

LAYOUT_SEEDS = [11, 12, 13]

# Every run ends with a tag error on a pending way whose merged writes come from both port
# kinds, every run powers ways down and up in one WAY_POWER write, and most runs meet an
# exclusive read whose fill fails
KNOWN_ISSUES = pytest.mark.xfail(
    reason="known issues: the line is lost after a double-bit tag error on a pending way with "
           "writes merged from a core and an I/O port; the tag pipe checker's occupancy assertion "
           "fires after a WAY_POWER write that powers ways down and up; an exclusive read whose "
           "fill fails still sets its monitor", strict=False)


@KNOWN_ISSUES
@pytest.mark.parametrize("seed", LAYOUT_SEEDS)
def test_all_features_layout(seed, monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", "1000")
    monkeypatch.setenv("KN_TB_PHASES", "3")
    run_top("cocotb_allfeature", "all_features", "layout", seed=seed)


@KNOWN_ISSUES
@pytest.mark.full
def test_all_features_full(monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", "6000")
    monkeypatch.setenv("KN_TB_PHASES", "6")
    run_top("cocotb_allfeature", "all_features", "full", seed=21)
