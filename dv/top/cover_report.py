#!/usr/bin/env python3
"""Merge the per-test cover databases and list every cover point with its hits.

Usage: cover_report.py [--out merged.yml] PATH...   (files or folders searched for coverage_*.yml)

Exits 1 when a bin of any cover point has no hit, and 2 when no database is found.
"""

import argparse
import sys
from pathlib import Path

import yaml


def databases(paths):
    found = []
    for path in map(Path, paths):
        if path.is_dir():
            found += sorted(path.rglob("coverage_*.yml"))
        elif path.is_file():
            found.append(path)
        else:
            raise SystemExit(f"cover_report: {path} does not exist")
    return found


def merge(files):
    """{point: {bin: hits}} summed over every database; a bin missing from one file counts 0 there."""
    merged = {}
    for name in files:
        data = yaml.safe_load(Path(name).read_text()) or {}
        for point, item in data.items():
            bins = item.get("bins:_hits")
            if bins is None:
                continue
            target = merged.setdefault(point, {})
            for key, hits in bins.items():
                target[str(key)] = target.get(str(key), 0) + int(hits)
    return merged


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("paths", nargs="+")
    parser.add_argument("--out", help="write the merged counts as YAML")
    args = parser.parse_args(argv)
    files = databases(args.paths)
    if not files:
        print("cover_report: no coverage_*.yml found", file=sys.stderr)
        return 2
    merged = merge(files)
    missed = 0
    print(f"{len(files)} cover databases")
    for point in sorted(merged):
        bins = merged[point]
        empty = [key for key, hits in bins.items() if hits == 0]
        missed += len(empty)
        print(f"{point}: {len(bins) - len(empty)} of {len(bins)} bins hit")
        for key, hits in bins.items():
            print(f"    {key}: {hits}{'  <-- no hit' if hits == 0 else ''}")
    if args.out:
        Path(args.out).write_text(yaml.safe_dump(merged, default_flow_style=False))
    total = sum(len(bins) for bins in merged.values())
    print(f"{total - missed} of {total} bins hit, {missed} without a hit")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
