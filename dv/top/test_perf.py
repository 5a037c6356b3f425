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


def test_read_hits():
    measure("read_hits")


@pytest.mark.full
def test_read_hits_full():
    measure("read_hits", "full")


@pytest.mark.full
def test_hit_mix_strobed_full():
    measure("hit_mix_strobed", "full")


@pytest.mark.full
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


def test_miss_stream_clean():
    measure("miss_stream_clean")


def test_miss_stream_clean_with_hits():
    measure("miss_stream_clean_with_hits")


def test_miss_stream_dirty():
    measure("miss_stream_dirty")


def test_hit_latency():
    measure("hit_latency")


def test_dirty_evictions_in_flight():
    measure("dirty_evictions_in_flight")


def test_misses_in_flight():
    measure("misses_in_flight")
