"""Every feature at once from every port, on fixed seeds."""

import pytest

import kn_cases
from top.runner import run_top

pytestmark = pytest.mark.top

CASES = kn_cases.load("top_allfeature")
LAYOUT = CASES["layout"]
LEDGER = CASES["layout_ledger"]
FULL = CASES["full"]

@pytest.mark.parametrize("seed", LAYOUT["seeds"])
def test_all_features_layout(seed, monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", str(LAYOUT["operations"]))
    monkeypatch.setenv("KN_TB_PHASES", str(LAYOUT["phases"]))
    monkeypatch.setenv("KN_TB_CASE", "layout")
    run_top("cocotb_allfeature", "all_features", "layout", seed=seed)


@pytest.mark.parametrize("seed", LEDGER["seeds"])
def test_all_features_ledger_layout(seed, monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", str(LEDGER["operations"]))
    monkeypatch.setenv("KN_TB_PHASES", str(LEDGER["phases"]))
    monkeypatch.setenv("KN_TB_CASE", "layout_ledger")
    run_top("cocotb_allfeature", "all_features", "layout", seed=seed)


# The full-size case table at the layout size
def test_all_features_full_table_layout(monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", str(FULL["operations"]))
    monkeypatch.setenv("KN_TB_PHASES", str(FULL["phases"]))
    monkeypatch.setenv("KN_TB_CASE", "full")
    run_top("cocotb_allfeature", "all_features", "layout", seed=FULL["seed"])


@pytest.mark.full
def test_all_features_full(monkeypatch):
    monkeypatch.setenv("KN_TB_OPERATIONS", str(FULL["operations"]))
    monkeypatch.setenv("KN_TB_PHASES", str(FULL["phases"]))
    monkeypatch.setenv("KN_TB_CASE", "full")
    run_top("cocotb_allfeature", "all_features", "full", seed=FULL["seed"])
