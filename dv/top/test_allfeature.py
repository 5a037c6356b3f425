"""Every feature at once from every port, on fixed seeds."""

import pytest

import kn_cases
from top.runner import run_top

pytestmark = pytest.mark.top

CASES = kn_cases.load("top_allfeature")
LAYOUT = CASES["layout"]
LEDGER = CASES["layout_ledger"]
FULL = CASES["full"]


def run_case(monkeypatch, name, size, seed):
    case = CASES[name]
    monkeypatch.setenv("KN_TB_OPERATIONS", str(case["operations"]))
    monkeypatch.setenv("KN_TB_PHASES", str(case["phases"]))
    monkeypatch.setenv("KN_TB_CASE", name)
    run_top("cocotb_allfeature", "all_features", size, seed=seed)


@pytest.mark.parametrize("seed", LAYOUT["seeds"])
def test_all_features_layout(seed, monkeypatch):
    run_case(monkeypatch, "layout", "layout", seed)


@pytest.mark.parametrize("seed", LEDGER["seeds"])
def test_all_features_ledger_layout(seed, monkeypatch):
    run_case(monkeypatch, "layout_ledger", "layout", seed)


# The full-size case table at the layout size
def test_all_features_full_table_layout(monkeypatch):
    run_case(monkeypatch, "full", "layout", FULL["seed"])


@pytest.mark.full
def test_all_features_full(monkeypatch):
    run_case(monkeypatch, "full", "full", FULL["seed"])
