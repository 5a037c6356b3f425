"""Unit tests of the distribution unit."""

import os

import pytest

import kn_cases
import kn_sim

# rtl/common.f holds kn_pkg; the list is deduplicated in case it ever moves out
SOURCES = list(
    dict.fromkeys(
        kn_sim.source_path("rtl/common/kn_pkg.sv").split()
        + kn_sim.read_filelist("rtl/common.f")
        + kn_sim.read_filelist("rtl/dist.f")
        + kn_sim.read_filelist("rtl/common_checkers.f")
        + kn_sim.read_filelist("rtl/dist_checkers.f")
    )
)

CASES = kn_cases.load("unit_dist")
CONFIGS = {name: tuple(sizes) for name, sizes in CASES["config"].items()}
BURSTS = CASES["bursts"]


def run(config, testcase, bursts=BURSTS["default"], seed=CASES["seed"]["default"]):
    ports, core_ports, slices = CONFIGS[config]
    results = kn_sim.BUILD / f"dist_{config}"
    os.makedirs(results, exist_ok=True)
    kn_sim.run(
        "kn_dist",
        SOURCES,
        "cocotb_dist",
        name=f"dist_{config}",
        parameters={"NUM_PORTS": ports, "NUM_CORE_PORTS": core_ports, "NUM_SLICES": slices},
        testcase=testcase,
        seed=seed,
        extra_env={
            "KN_NUM_PORTS": str(ports),
            "KN_NUM_CORE_PORTS": str(core_ports),
            "KN_NUM_SLICES": str(slices),
            "KN_RANDOM_BURSTS": str(bursts),
            "KN_SEED": str(seed),
            "KN_RESULTS": str(results),
        },
        # The full-size model runs one short test, so its C++ is compiled
        # without optimization: 215 CPU seconds to build instead of 634 at -O1,
        # for a test of 6 s instead of 3
        optimize="-O0" if config == "full" else kn_sim.UNIT_OPTIMIZE,
    )


@pytest.mark.parametrize("config,seed", [(case["config"], case["seed"]) for case in CASES["random"]])
def test_dist_random(config, seed):
    run(config, ["random_traffic", "one_id_traffic"], bursts=BURSTS["random"], seed=seed)


@pytest.mark.parametrize("config", ["p2s2", "p3s4"])
def test_dist_shapes(config):
    run(config, "shapes")


def test_dist_reset():
    run("p3s4", "reset_in_traffic")


def test_dist_stream():
    run("p2s2", ["read_stream", "read_stream_two_credits"])


def test_dist_latency():
    run("p2s2", "read_latency")


def test_dist_full():
    run("full", ["random_traffic"], bursts=BURSTS["full"])


def test_dist_stream_two_ports():
    run("p2s2", "read_stream_two_ports")
