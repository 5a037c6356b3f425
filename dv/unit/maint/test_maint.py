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


def run_maint(config, testcase, **env):
    """Runs one cocotb test of cocotb_maint on kn_maint at one configuration."""
    name, slices, sets, slice_idx = config
    kn_sim.run(
        "kn_maint",
        SOURCES,
        "cocotb_maint",
        name=f"maint_{name}",
        parameters={"NUM_SLICES": slices, "NUM_SETS": sets},
        testcase=testcase,
        extra_env={"KN_NUM_SLICES": str(slices), "KN_NUM_SETS": str(sets), "KN_SLICE_IDX": str(slice_idx), **env},
    )


@pytest.mark.parametrize("config", CONFIGS, ids=[c[0] for c in CONFIGS])
@pytest.mark.parametrize("testcase", TESTS)
def test_maint(config, testcase):
    run_maint(config, testcase)


SCRUB_SHARE = list(kn_cases.load("unit_maint")["scrub_share"])


@pytest.mark.parametrize("config", CONFIGS, ids=[c[0] for c in CONFIGS])
@pytest.mark.parametrize("case", SCRUB_SHARE)
def test_maint_scrub_share(config, case):
    run_maint(config, "walks_beside_scrubber", KN_SCRUB_CASE=case)
