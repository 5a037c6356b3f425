"""Unit tests of the maintenance unit kn_maint."""

import pytest

import kn_cases
import kn_sim

SOURCES = kn_sim.COMMON + kn_sim.read_filelist("rtl/maint.f") + kn_sim.read_filelist("rtl/maint_checkers.f")

# (name, NUM_SLICES, NUM_SETS, slice index)
CONFIGS = [(c["name"], c["slices"], c["sets"], c["slice_index"]) for c in kn_cases.load("unit_maint")["config"]]

TESTS = [
    "range_walk",
    "set_way_walks",
    "completion_waits_for_tracked",
    "power_down_and_up",
    "scrub_cadence",
]


@pytest.mark.parametrize("config", CONFIGS, ids=[c[0] for c in CONFIGS])
@pytest.mark.parametrize("testcase", TESTS)
def test_maint(config, testcase):
    name, slices, sets, slice_idx = config
    kn_sim.run(
        "kn_maint",
        SOURCES,
        "cocotb_maint",
        name=f"maint_{name}",
        parameters={"NUM_SLICES": slices, "NUM_SETS": sets},
        testcase=testcase,
        extra_env={"KN_NUM_SLICES": str(slices), "KN_NUM_SETS": str(sets), "KN_SLICE_IDX": str(slice_idx)},
    )


SCRUB_SHARE = list(kn_cases.load("unit_maint")["scrub_share"])


@pytest.mark.parametrize("config", CONFIGS, ids=[c[0] for c in CONFIGS])
@pytest.mark.parametrize("case", SCRUB_SHARE)
def test_maint_scrub_share(config, case):
    name, slices, sets, slice_idx = config
    kn_sim.run(
        "kn_maint",
        SOURCES,
        "cocotb_maint",
        name=f"maint_{name}",
        parameters={"NUM_SLICES": slices, "NUM_SETS": sets},
        testcase="walks_beside_scrubber",
        extra_env={
            "KN_NUM_SLICES": str(slices),
            "KN_NUM_SETS": str(sets),
            "KN_SLICE_IDX": str(slice_idx),
            "KN_SCRUB_CASE": case,
        },
    )
