#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them against their tests.

draw UNIT N   picks N lines of the unit's RTL with shuf (half control, half
              data where the unit has both) and appends one row per line
run [ID...]   applies each mutant to a copy of rtl/ and runs its test there
ci            runs the rows of the units in dv/mutants_enabled.txt

A kill is the test's own failure. A build error, a missing line or a
wall-clock time-out is not a kill; it is reported and fails the run.
"""

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants_enabled.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "waiver"]
HEADER_NOTE = (
    "# Deliberate test bugs: each row is one RTL fault that is applied to a copy of rtl/ and\n"
    "# run against the test named in its row, which must fail. The repository RTL never\n"
    "# carries them. A waiver gives the reason a survivor is accepted (at most two).\n"
)
MAX_WAIVERS = 2
TIMEOUT_S = 900

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<=[\w)\]}]) & (?=[\w(~!{'])", " | "),
    ("bitor-to-bitand", r"(?<=[\w)\]}]) \| (?=[\w(~!{'])", " & "),
    ("xor-to-xnor", r"(?<=[\w)\]}]) \^ (?=[\w(~!{'])", " ~^ "),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("drop-not", r"!(?=[\w(])", ""),
    ("inc-to-dec", r"\+ 1'b1|\+ 1\b", "- 1'b1"),
    ("dec-to-inc", r"- 1'b1|- 1\b", "+ 1'b1"),
    ("flip-bit-0", r"1'b0", "1'b1"),
    ("flip-bit-1", r"1'b1", "1'b0"),
    ("fill-0-to-1", r"'0\b", "'1"),
    ("fill-1-to-0", r"'1\b", "'0"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("if-polarity", r"\bif \((.*)\)(?= begin|\s*$)", r"if (!(\1))"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|_en\b|enable|full|empty|count|index|pointer|state|"
    r"gnt|req|accept|take|return|credit|mask|push|pop|rst|stall|replay|hazard"
)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|package\b|endpackage|import\b|input\b|output\b|"
    r"parameter\b|localparam\b|typedef\b|logic\b|bit\b|int\b|function\b|endfunction|"
    r"assert\b|assume\b|cover\b|else \$error|\$error|end\b|begin\b|endcase|default:|for \()"
)


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}: unparsed row: {line!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = [HEADER_NOTE.rstrip("\n"), "\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def unit_sources(unit):
    """RTL files of a unit: rtl/<unit>.f without packages of other units or macro models."""
    file_list = ROOT / "rtl" / f"{unit}.f"
    if not file_list.exists():
        sys.exit(f"no file list {file_list.relative_to(ROOT)} for unit {unit}")
    sources = []
    for line in file_list.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith(f"rtl/{unit}/") and line.endswith(".sv") and "/sim/" not in line:
            sources.append(line)
    if not sources:
        sys.exit(f"unit {unit} has no RTL under rtl/{unit}/")
    return sources


def applicable(text):
    code = text.split("//")[0]
    return [op for op in OPERATORS if re.search(op[1], code)]


def mutate(text, operator):
    code, _, comment = text.partition("//")
    new_code = re.sub(operator[1], operator[2], code, count=1)
    return new_code + ("//" + comment if comment else "")


def default_test(unit, source):
    """The test function named after the module, or the unit's whole test file."""
    test_file = f"dv/unit/{unit}/test_{unit}.py"
    path = ROOT / test_file
    if not path.exists():
        sys.exit(f"no test file {test_file} for unit {unit}")
    text = path.read_text()
    words = Path(source).stem.removeprefix("kn_").split("_")
    for length in range(len(words), 0, -1):
        name = "test_" + "_".join(words[:length])
        if re.search(rf"^def {name}\(", text, re.M):
            return f"{test_file}::{name}"
    return test_file


def random_source(seed, directory):
    """A reproducible byte stream for shuf --random-source."""
    path = Path(directory) / "random_source"
    with open(path, "wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuf(lines, count, source):
    if count == 0 or not lines:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    for source in unit_sources(args.unit):
        lines = (ROOT / source).read_text().splitlines()
        for number, text in enumerate(lines, 1):
            if SKIP_LINE.match(text) or not applicable(text) or (source, str(number)) in taken:
                continue
            # Reset values count as control
            previous = lines[number - 2] if number > 1 else ""
            control = CONTROL_WORDS.search(text.split("//")[0]) or re.search(r"\brst_n?i\b", previous)
            kind = "control" if control else "data"
            pools[kind].append(f"{source}:{number}")
    control_count = min(len(pools["control"]), (args.count + 1) // 2)
    data_count = min(len(pools["data"]), args.count - control_count)
    control_count = min(len(pools["control"]), args.count - data_count)
    with tempfile.TemporaryDirectory() as directory:
        source = random_source(args.seed, directory)
        picked = [("control", p) for p in shuf(pools["control"], control_count, source)]
        picked += [("data", p) for p in shuf(pools["data"], data_count, source)]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for kind, place in picked:
        file, number = place.rsplit(":", 1)
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        operators = applicable(text)
        operator = random.Random(f"{args.seed}:{place}").choice(operators)
        new = mutate(text, operator)
        rows.append(
            dict(
                id=str(next_id),
                unit=args.unit,
                file=file,
                line=number,
                old=text.strip(),
                new=new.strip(),
                kind=kind,
                test=default_test(args.unit, file),
                waiver="",
            )
        )
        print(f"{next_id}\t{file}:{number}\t{operator[0]}\t{kind}")
        next_id += 1
    write_table(args.table, rows)


def build_failed(report):
    """True when a test of the report failed because its model did not build."""
    if not report.exists():
        return False
    for case in ElementTree.parse(report).iter("testcase"):
        for outcome in list(case.iter("failure")) + list(case.iter("error")):
            if "BuildError" in outcome.get("message", ""):
                return True
    return False


def run_one(row):
    """Returns (outcome, detail) with outcome killed, survived, build-error, line-gone or timeout."""
    with tempfile.TemporaryDirectory(prefix=f"kn_mutant_{row['id']}_") as directory:
        rtl_copy = Path(directory) / "rtl"
        shutil.copytree(ROOT / "rtl", rtl_copy)
        target = rtl_copy / Path(row["file"]).relative_to("rtl")
        lines = target.read_text().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            return "line-gone", f"{row['file']}:{row['line']} no longer reads {row['old']!r}"
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        target.write_text("\n".join(lines))

        env = dict(os.environ, KN_RTL_ROOT=str(rtl_copy), KN_BUILD=str(Path(directory) / "build"))
        report = Path(directory) / "report.xml"
        command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", "-p", "no:xdist",
                   f"--junitxml={report}", row["test"]]
        try:
            result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True,
                                    timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return "timeout", f"no result after {TIMEOUT_S} s"
        output = result.stdout + result.stderr
        if build_failed(report):
            return "build-error", "the mutant does not build"
        if result.returncode == 0:
            return "survived", "the test passed"
        if result.returncode == 1:
            return "killed", "the test failed"
        return "error", f"pytest exit code {result.returncode}: {output[-400:]}"


def run_rows(rows, jobs):
    failures = 0
    waivers = [row for row in rows if row["waiver"]]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(run_one, rows))
    for row, (outcome, detail) in zip(rows, outcomes):
        note = ""
        if outcome == "survived" and row["waiver"]:
            note = f" (waived: {row['waiver']})"
        elif outcome != "killed":
            failures += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}: {detail}{note}")
    killed = sum(outcome == "killed" for outcome, _ in outcomes)
    print(f"{killed} of {len(rows)} mutants killed, {len(waivers)} waived, {failures} failing")
    return failures


def run(args):
    rows = read_table(args.table)
    if args.ids:
        wanted = set(args.ids)
        unknown = wanted - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"unknown mutant ids: {sorted(unknown)}")
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit(f"no mutant rows to run in {args.table}")
    sys.exit(1 if run_rows(rows, args.jobs) else 0)


def ci(args):
    if not ENABLED.exists():
        sys.exit(f"missing {ENABLED.relative_to(ROOT)}")
    units = [line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()]
    units = [unit for unit in units if unit]
    rows = read_table(args.table)
    waived = [row for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
    if not units:
        print(f"mutants: no unit is enabled in {ENABLED.relative_to(ROOT)}, nothing to run")
        return
    selected = [row for row in rows if row["unit"] in units]
    for unit in units:
        if not any(row["unit"] == unit for row in selected):
            sys.exit(f"unit {unit} is enabled but has no rows in the table")
    sys.exit(1 if run_rows(selected, args.jobs) else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", default="1")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    commands.add_parser("ci")
    args = parser.parse_args()
    {"draw": draw, "run": run, "ci": ci}[args.command](args)


if __name__ == "__main__":
    main()
