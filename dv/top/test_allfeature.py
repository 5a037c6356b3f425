"""Every feature at once from every port, on fixed seeds."""

import pytest

from top.runner import run_top

pytestmark = pytest.mark.top

LAYOUT_SEEDS = [11, 12, 13]

# Kept as an expected failure until a full-size run has finished
NOT_RUN_FULL = pytest.mark.xfail(reason="no full-size run has finished yet", strict=False)


@pytest.mark.parametrize("seed", LAYOUT_SEEDS)
def test_all_features_layout(seed, monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", "1000")
    monkeypatch.setenv("KN_TB_PHASES", "3")
    run_top("cocotb_allfeature", "all_features", "layout", seed=seed)


@NOT_RUN_FULL
@pytest.mark.full
def test_all_features_full(monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", "6000")
    monkeypatch.setenv("KN_TB_PHASES", "6")
    run_top("cocotb_allfeature", "all_features", "full", seed=21)
