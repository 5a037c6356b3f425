"""Build and run kn_tb_top for the pytest files of this folder."""

import json
import os

import pytest

import kn_cases
import kn_sim
from model import FULL, LAYOUT

ROOT = kn_sim.ROOT
WRAPPER = "dv/top/kn_tb_top.sv"
REQUIRED = ("rtl/top/kn_top.sv", "rtl/kn_top.f", "rtl/kn_checkers.f")
# Sizes with an RTL configuration, rtl/kn_cfg_<size>.f
CONFIGS = {"full": FULL, "layout": LAYOUT}

# kn_top stops at elaboration when its parameters and kn_cfg_pkg name two sizes
TOP_ARGS = ["-Werror-USERFATAL"]
# At the full size Verilator compiles kn_slice once as a hierarchical block and
# instantiates it sixteen times, instead of generating every slice on its own.
# The slice checker is then bound at the MSHR boundary (see the bind file).
HIERARCHICAL_ARGS = ["--hierarchical", str(ROOT / "dv/top/kn_slice_hier.vlt")]
SLICE_BINDS = "rtl/checkers/kn_slice_binds.sv"
HIERARCHICAL_SLICE_BINDS = "dv/top/kn_slice_hier_binds.sv"


def sources(config):
    """kn_top at one size with its checkers and the wrapper; fails, never skips, while the top is missing."""
    size_list = f"rtl/kn_cfg_{config}.f"
    missing = [name for name in REQUIRED + (size_list,) if not (ROOT / name).exists()]
    if missing:
        pytest.fail(f"kn_top cannot be built yet: {', '.join(missing)} missing", pytrace=False)
    files = kn_sim.COMMON + kn_sim.read_filelist(size_list) + kn_sim.read_filelist("rtl/kn_top.f")
    checkers = kn_sim.read_filelist("rtl/kn_checkers.f")
    if config == "full":
        slice_binds = kn_sim.source_path(SLICE_BINDS)
        assert slice_binds in checkers, f"{SLICE_BINDS} is not in rtl/kn_checkers.f"
        checkers[checkers.index(slice_binds)] = str(ROOT / HIERARCHICAL_SLICE_BINDS)
    files += checkers
    files.append(str(ROOT / WRAPPER))
    return files


def build_args(config):
    """Verilator options of the kn_tb_top build at one size."""
    return TOP_ARGS + (HIERARCHICAL_ARGS if config == "full" else [])


def output_dir(testcase, config):
    """build/<test>, or build/<test>_full for the full size, so the two sizes keep their own results."""
    return kn_sim.BUILD / (f"{testcase}_full" if config == "full" else testcase)


def run_top(module, testcase, config="layout", seed=None, timeout=None):
    """Run one cocotb test of dv/top/<module>.py on a named configuration."""
    if seed is None:
        seed = kn_cases.load("top_seed")["seed"]
    cfg = CONFIGS[config]
    out = output_dir(testcase, config)
    out.mkdir(parents=True, exist_ok=True)
    env = {
        "KN_TB_CONFIG": json.dumps(cfg.parameters()),
        "KN_TB_SEED": str(seed),
        "KN_TB_BUILD": str(out),
        "KN_TB_TEST": testcase,
    }
    if timeout:
        env["KN_TB_TIMEOUT"] = str(timeout)
    return kn_sim.run(
        "kn_tb_top",
        sources(config),
        f"top.{module}",
        # pytest-xdist workers get their own model build
        name=f"kn_tb_top_{config}",
        parameters=cfg.parameters(),
        testcase=testcase,
        seed=seed,
        extra_args=build_args(config),
        extra_env=env,
        # Its tests run for minutes, so the model keeps Verilator's -Os
        optimize="-Os",
    )


def figures(testcase, config="layout"):
    path = output_dir(testcase, config) / "figures.json"
    return json.loads(path.read_text()) if path.exists() else {}
