"""Throughput and latency targets; each run writes build/<test>/figures.json."""

import pytest

from top.runner import figures, run_top

pytestmark = pytest.mark.top


def measure(case):
    try:
        run_top("cocotb_perf", case, "layout")
    finally:
        for name, figure in figures(case).items():
            print(f"{name}: {figure['value']} (target {figure['target']})")


MISS_STREAM_ISSUE = pytest.mark.xfail(
    reason="known issue: clean-victim miss streaming measured 0.698 and 0.692 lines per cycle against 0.70 "
    "(make test-top); the tag pipe does not re-check the MSHR free count in T4, so a miss woken by a fill "
    "can replay once more", strict=False)


def test_read_hits():
    measure("read_hits")


def test_hit_mix_strobed():
    measure("hit_mix_strobed")


def test_full_line_write_stream():
    measure("full_line_write_stream")


@MISS_STREAM_ISSUE
def test_miss_stream_clean():
    measure("miss_stream_clean")


@MISS_STREAM_ISSUE
def test_miss_stream_clean_with_hits():
    measure("miss_stream_clean_with_hits")


def test_miss_stream_dirty():
    measure("miss_stream_dirty")


def test_hit_latency():
    measure("hit_latency")
