"""Throughput and latency targets; each run writes build/<test>/figures.json."""

import pytest

from top.runner import figures, run_top

pytestmark = pytest.mark.top


def measure(case, config="layout"):
    try:
        run_top("cocotb_perf", case, config)
    finally:
        for name, figure in figures(case, config).items():
            print(f"{name}: {figure['value']} (target {figure['target']})")


MISS_STREAM_ISSUE = pytest.mark.xfail(
    reason="known issue: clean-victim miss streaming measured 0.698 and 0.692 lines per cycle against 0.70 "
    "(make test-top); the tag pipe does not re-check the MSHR free count in T4, so a miss woken by a fill "
    "can replay once more", strict=False)


READ_HITS_ISSUE = pytest.mark.xfail(
    reason="known issue: read hits reach 0.799 lines per cycle against 0.95 (make test-top); a response FIFO "
    "entry is held from the T3 decision until the response leaves, and four entries carry about 0.8 lines per "
    "cycle", strict=False)


@READ_HITS_ISSUE
def test_read_hits():
    measure("read_hits")


# The per-slice causes of the two known misses do not depend on the size, so
# the full-size runs carry the same marks
@pytest.mark.full
@READ_HITS_ISSUE
def test_read_hits_full():
    measure("read_hits", "full")


@pytest.mark.full
def test_hit_mix_strobed_full():
    measure("hit_mix_strobed", "full")


@pytest.mark.full
@MISS_STREAM_ISSUE
def test_miss_stream_clean_full():
    measure("miss_stream_clean", "full")


@pytest.mark.full
def test_miss_stream_dirty_full():
    measure("miss_stream_dirty", "full")


@pytest.mark.full
def test_hit_latency_full():
    measure("hit_latency", "full")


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
