"""Unit tests of the shared primitives."""

import pytest

import kn_cases
import kn_sim

COMMON = kn_sim.read_filelist("rtl/common.f")
ASAP7 = kn_sim.read_filelist("rtl/common_asap7.f") + kn_sim.read_filelist("rtl/common_asap7_sim.f")
CHECKERS = kn_sim.read_filelist("rtl/common_checkers.f")
CASES = kn_cases.load("unit_common")
SEEDS = CASES["seeds"]


@pytest.mark.parametrize("data_w", CASES["secded_data_widths"])
def test_secded(data_w):
    kn_sim.run(
        "kn_secded_tb",
        COMMON + ["dv/unit/common/kn_secded_tb.sv"],
        "cocotb_secded",
        name=f"secded_{data_w}",
        parameters={"DATA_W": data_w},
        extra_env={"KN_DATA_W": str(data_w), "KN_SEED": str(SEEDS[f"secded_{data_w}"])},
    )


@pytest.mark.parametrize("width,depth,fall_through", CASES["fifo"])
def test_fifo(width, depth, fall_through):
    kn_sim.run(
        "kn_fifo",
        COMMON + CHECKERS,
        "cocotb_fifo",
        name=f"fifo_{width}x{depth}_{fall_through}",
        parameters={"WIDTH": width, "DEPTH": depth, "FALL_THROUGH": fall_through},
        extra_env={
            "KN_WIDTH": str(width),
            "KN_DEPTH": str(depth),
            "KN_FALL_THROUGH": str(fall_through),
            "KN_SEED": str(SEEDS[f"fifo_{width}x{depth}_{fall_through}"]),
        },
    )


@pytest.mark.parametrize("n", CASES["rr_arb_inputs"])
def test_rr_arb(n):
    kn_sim.run(
        "kn_rr_arb",
        COMMON + CHECKERS,
        "cocotb_rr_arb",
        name=f"rr_arb_{n}",
        parameters={"N": n},
        extra_env={"KN_N": str(n), "KN_SEED": str(SEEDS[f"rr_arb_{n}"])},
    )


@pytest.mark.parametrize("depth", CASES["credit_depths"])
def test_credit_cnt(depth):
    kn_sim.run(
        "kn_credit_cnt",
        COMMON + CHECKERS,
        "cocotb_credit_cnt",
        name=f"credit_cnt_{depth}",
        parameters={"DEPTH": depth},
        extra_env={"KN_DEPTH": str(depth), "KN_SEED": str(SEEDS[f"credit_cnt_{depth}"])},
    )


RAM_CASES = [tuple(case) for case in CASES["ram"]]


@pytest.mark.parametrize("build,kind,depth,width", RAM_CASES)
def test_ram(build, kind, depth, width):
    name = f"ram_{build}_{kind}_{depth}x{width}"
    kn_sim.run(
        f"kn_ram_{kind}",
        COMMON if build == "behavioral" else ASAP7,
        "cocotb_ram",
        name=name,
        parameters={"DEPTH": depth, "WIDTH": width},
        extra_env={"KN_KIND": kind, "KN_DEPTH": str(depth), "KN_WIDTH": str(width), "KN_SEED": str(SEEDS[name])},
    )


@pytest.mark.parametrize("kind,depth,width", [case[1:] for case in RAM_CASES if case[0] == "asap7"])
def test_ram_mapping(kind, depth, width):
    kn_sim.run(
        f"kn_ram_{kind}",
        ASAP7,
        "cocotb_ram_map",
        name=f"ram_asap7_{kind}_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
        extra_env={"KN_KIND": kind, "KN_DEPTH": str(depth), "KN_WIDTH": str(width)},
    )


@pytest.mark.parametrize("stages", CASES["reset_sync_stages"])
def test_reset_sync(stages):
    kn_sim.run(
        "kn_reset_sync",
        COMMON,
        "cocotb_reset_sync",
        name=f"reset_sync_{stages}",
        parameters={"STAGES": stages},
        extra_env={"KN_STAGES": str(stages)},
    )


def test_clk_gate():
    kn_sim.run("kn_clk_gate", COMMON, "cocotb_clk_gate", name="clk_gate")
