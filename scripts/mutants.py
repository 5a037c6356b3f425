#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them against their tests.

draw UNIT N   picks N lines of the unit's RTL with shuf (half control, half
              data where the unit has both, or --control of them control) and
              appends one row per line; its test column names the unit's test
              file until a single pytest test id is chosen for the row
run [ID...]   applies each mutant to a copy of rtl/ and runs its test there
ci            runs the rows of the units in dv/mutants_enabled.txt

A kill is the test's own failure. A build error, a missing line or a
wall-clock time-out is not a kill; it is reported and fails the run. A
survivor passes only with a waiver: "eqy TOP [NAME=VALUE ...]: reason" has eqy
prove the mutant equivalent, "sby TOP HARNESS [NAME=VALUE ...]: reason" has
SymbiYosys prove the miter HARNESS of TOP against the mutant's copy of TOP,
and any other text is a written waiver, of which the table may hold two.
Mutants run in parallel, each in its own folder under KN_MUTANT_BUILD.
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants_enabled.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "waiver"]
HEADER_NOTE = (
    "# Deliberate test bugs: each row is one RTL fault that is applied to a copy of rtl/ and\n"
    "# run against the test named in its row, which must fail. The repository RTL never\n"
    "# carries them. A waiver gives the reason a survivor is accepted (at most two), unless\n"
    "# it names the eqy or sby proof that shows the mutant equivalent.\n"
)
MAX_WAIVERS = 2
TIMEOUT_S = int(os.environ.get("KN_MUTANT_TIMEOUT", "600"))
# Absolute, because the cocotb runner refuses a relative results path, and that
# refusal would otherwise read as the test's own failure
BUILD = Path(os.environ.get("KN_MUTANT_BUILD", ROOT / "build" / "mutants")).resolve()

# RTL files of each unit, as patterns under rtl/, and its test file
UNITS = {
    "csr": (["csr/kn_csr*.sv"], "dv/unit/csr/test_csr.py"),
    "dist": (["dist/kn_*.sv"], "dv/unit/dist/test_dist.py"),
    "maint": (["slice/kn_maint.sv"], "dv/unit/maint/test_maint.py"),
    "ingress": (
        ["slice/kn_ingress*.sv", "slice/kn_wdb.sv", "slice/kn_regulator.sv"],
        "dv/unit/ingress/test_ingress.py",
    ),
    "data": (
        ["slice/kn_data*.sv", "slice/kn_fill_merge.sv", "slice/kn_rsp_fifo.sv", "slice/kn_amo_alu.sv"],
        "dv/unit/data/test_data.py",
    ),
    "tagpipe": (
        [
            "slice/kn_tagpipe*.sv",
            "slice/kn_tp_*.sv",
            "slice/kn_tag_ram.sv",
            "slice/kn_replay_q.sv",
            "slice/kn_repl.sv",
            "slice/kn_stash.sv",
            "slice/kn_atomic.sv",
        ],
        "dv/unit/tagpipe/test_tagpipe.py",
    ),
    "mshr_mem": (["slice/kn_mshr*.sv", "slice/kn_mem*.sv"], "dv/unit/mshr_mem/test_mshr_mem.py"),
}

# File lists that build each unit, for the equivalence proofs
FILE_LISTS = {
    "csr": ["rtl/common.f", "rtl/csr.f"],
    "dist": ["rtl/common.f", "rtl/dist.f"],
    "maint": ["rtl/common.f", "rtl/maint.f"],
    "ingress": ["rtl/common.f", "rtl/ingress_data.f"],
    "data": ["rtl/common.f", "rtl/ingress_data.f"],
    "tagpipe": ["rtl/common.f", "rtl/tagpipe.f"],
    "mshr_mem": ["rtl/common.f", "rtl/mshr_mem.f"],
}

# A survivor whose waiver column starts with "eqy TOP [NAME=VALUE ...]:" is
# accepted only when eqy proves TOP with those parameters equivalent to the
# mutant; such a row is not counted as a waiver
EQY_WAIVER = re.compile(r"^eqy (\w+)((?: \w+=\w+)*):")

# "sby TOP HARNESS [NAME=VALUE ...]:" names a SystemVerilog miter under
# formal/ whose top is the file's own name, with those parameters. It
# instantiates TOP (the repository RTL) and TOP_gate, which is the mutant copy
# of TOP renamed, and asserts equal outputs with the invariants that its
# induction needs. Such a row is not counted as a waiver.
SBY_WAIVER = re.compile(r"^sby (\w+) (formal/\S+\.sv)((?: \w+=\w+)*):")


def proved_by_tool(waiver):
    return bool(EQY_WAIVER.match(waiver) or SBY_WAIVER.match(waiver))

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
    """RTL files of a unit, relative to the repository root."""
    if unit not in UNITS:
        sys.exit(f"unknown unit {unit}, known units: {', '.join(sorted(UNITS))}")
    sources = set()
    for pattern in UNITS[unit][0]:
        sources.update(path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl").glob(pattern))
    if not sources:
        sys.exit(f"unit {unit} has no RTL matching {UNITS[unit][0]}")
    return sorted(sources)


def applicable(text):
    code = text.split("//")[0]
    return [op for op in OPERATORS if re.search(op[1], code)]


def mutate(text, operator):
    code, _, comment = text.partition("//")
    new_code = re.sub(operator[1], operator[2], code, count=1)
    return new_code + ("//" + comment if comment else "")


def default_test(unit):
    """The unit's test file; a row runs one test id of it, chosen before its first run."""
    test_file = UNITS[unit][1]
    if not (ROOT / test_file).exists():
        sys.exit(f"no test file {test_file} for unit {unit}")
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
    wanted_control = (args.count + 1) // 2 if args.control is None else args.control
    control_count = min(len(pools["control"]), wanted_control)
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
                test=default_test(args.unit),
                waiver="",
            )
        )
        print(f"{next_id}\t{file}:{number}\t{operator[0]}\t{kind}")
        next_id += 1
    write_table(args.table, rows)


def report_outcomes(report):
    """Test count and failure messages of a junit report."""
    if not report.exists():
        return 0, []
    cases = list(ElementTree.parse(report).iter("testcase"))
    messages = []
    for case in cases:
        for outcome in list(case.iter("failure")) + list(case.iter("error")):
            # The exception line only; the traceback text quotes kn_sim source
            messages.append(outcome.get("message") or "")
    return len(cases), messages


def find_line(lines, index, old):
    """Index of the row's line: at its number, or where edits above it have moved it.

    A moved line must be the one copy of its text nearest the recorded number.
    """
    if index < len(lines) and lines[index].strip() == old:
        return index
    places = sorted((abs(n - index), n) for n, text in enumerate(lines) if text.strip() == old)
    if not places or (len(places) > 1 and places[0][0] == places[1][0]):
        return None
    return places[0][1]


def sources(root, file_lists):
    files = []
    for file_list in file_lists:
        for line in (root / file_list).read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                files.append(str(root / line))
    return " ".join(dict.fromkeys(files))


def prove_equivalent(row, folder):
    """Runs eqy on the row's top with the repository RTL as gold and the mutant copy as gate."""
    match = EQY_WAIVER.match(row["waiver"])
    top = match.group(1)
    params = " ".join(f"-G {word}" for word in match.group(2).split())

    def side(root):
        return (f"read_slang --ignore-assertions -I {root}/rtl/common --top {top} {params} "
                f"{sources(root, FILE_LISTS[row['unit']])}\n"
                f"prep -top {top}\nmemory_map\nopt -fast\nasync2sync\n")

    config = folder / "equivalence.eqy"
    config.write_text(f"[gold]\n{side(ROOT)}\n[gate]\n{side(folder)}\n"
                      "[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 1\n")
    try:
        result = subprocess.run(["eqy", "-f", "-d", str(folder / "eqy"), str(config)], cwd=folder,
                                capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False, f"eqy gave no result after {TIMEOUT_S} s"
    except FileNotFoundError:
        return False, "eqy is not on PATH"
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    return proved, "eqy proved the mutant equivalent" if proved else "eqy did not prove equivalence"


def prove_by_sby(row, folder):
    """Runs the row's SymbiYosys miter of the repository's TOP against the mutant copy of TOP."""
    match = SBY_WAIVER.match(row["waiver"])
    top, harness = match.group(1), ROOT / match.group(2)
    params = " ".join(f"-G {word}" for word in match.group(3).split())
    if not harness.is_file():
        return False, f"{match.group(2)} does not exist"
    mutated = (folder / row["file"]).read_text()
    declaration = re.compile(rf"^(\s*module\s+){top}\b", re.M)
    if len(declaration.findall(mutated)) != 1:
        return False, f"{row['file']} does not declare module {top} exactly once"
    proof = folder / "sby"
    shutil.rmtree(proof, ignore_errors=True)
    proof.mkdir(parents=True)
    gate = proof / f"{top}_gate.sv"
    gate.write_text(declaration.sub(rf"\g<1>{top}_gate", mutated))
    gold = sources(ROOT, FILE_LISTS[row["unit"]])
    config = proof / "equivalence.sby"
    # Bitwuzla, because yices had not finished the induction of the write-tracking miter after 15 minutes
    config.write_text(
        "[options]\nmode prove\ndepth 1\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n"
        f"read_slang -I {ROOT}/rtl/common {gold} {gate} {harness} --top {harness.stem} {params}\n"
        f"prep -top {harness.stem}\nmemory_map\nopt_clean\nasync2sync\n")
    try:
        subprocess.run(["sby", "-f", "-d", str(proof / "run"), str(config)], cwd=proof,
                       capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False, f"sby gave no result after {TIMEOUT_S} s"
    except FileNotFoundError:
        return False, "sby is not on PATH"
    status = proof / "run" / "status"
    words = status.read_text().split() if status.is_file() else ["MISSING"]
    if words[0] == "PASS":
        sizes = f" at{match.group(3)}" if match.group(3) else ""
        return True, f"sby proved {harness.stem}{sizes} (the mutant equivalent) by 1-induction"
    return False, f"sby did not prove {harness.stem}: {words[0]}"


def run_one(row):
    """Returns (outcome, detail, seconds); outcome is killed, survived, build-error, line-gone,
    timeout or error."""
    started = time.monotonic()
    folder = BUILD / f"mutant_{row['id']}"
    if folder.exists():
        shutil.rmtree(folder)
    rtl_copy = folder / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)
    target = rtl_copy / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().split("\n")
    index = find_line(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return "line-gone", f"{row['file']} no longer holds {row['old']!r} near line {row['line']}", 0.0
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines))

    env = dict(os.environ, KN_RTL_ROOT=str(rtl_copy), KN_BUILD=str(folder / "build"))
    report = folder / "report.xml"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", "-p", "no:xdist",
               f"--junitxml={report}", row["test"]]
    # The simulator runs below pytest, so a time-out ends the whole session
    with open(folder / "pytest.log", "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no result after {TIMEOUT_S} s", time.monotonic() - started
    seconds = time.monotonic() - started
    count, messages = report_outcomes(report)
    if any("BuildError" in message for message in messages):
        return "build-error", "the mutant does not build", seconds
    if any("missing sources" in message for message in messages):
        return "error", "the test did not find its sources", seconds
    if count != 1:
        return "error", f"{row['test']} ran {count} tests, a row names exactly one", seconds
    if returncode == 0:
        if EQY_WAIVER.match(row["waiver"]):
            proved, detail = prove_equivalent(row, folder)
            return ("equivalent" if proved else "survived"), detail, time.monotonic() - started
        if SBY_WAIVER.match(row["waiver"]):
            proved, detail = prove_by_sby(row, folder)
            return ("equivalent" if proved else "survived"), detail, time.monotonic() - started
        return "survived", "the test passed", seconds
    if any("NotImplementedError" in message for message in messages):
        return "error", "the test harness refused its set-up", seconds
    if returncode == 1 and messages:
        return "killed", "the test failed", seconds
    tail = (folder / "pytest.log").read_text()[-400:]
    return "error", f"pytest exit code {returncode}: {tail}", seconds


def estimated_seconds(rows, timing):
    """CPU seconds of each row's model build and test run in the test step's timing log.

    The log (dv/kn_sim.py) names the pytest test of every run and the model
    of every build; a mutant builds its test's model afresh and runs the test.
    """
    if timing is None or not timing.is_file():
        return {}
    builds, runs = {}, {}
    for line in timing.read_text().splitlines():
        try:
            record = json.loads(line)
        except json.JSONDecodeError:
            continue
        model = record.get("model", "").removesuffix("_cov")
        if record.get("kind") == "build":
            builds[model] = max(builds.get(model, 0.0), record["cpu_s"])
        elif record.get("test"):
            runs[record["test"]] = (model, record["cpu_s"])
    estimate = {}
    for row in rows:
        if row["test"] in runs:
            model, seconds = runs[row["test"]]
            estimate[row["id"]] = builds.get(model, 0.0) + seconds
    return estimate


def cpu_seconds(row):
    """CPU seconds of the row's model build and test run, from its timing log."""
    log = BUILD / f"mutant_{row['id']}" / "build" / "cpu_times.jsonl"
    totals = {"build": 0.0, "run": 0.0}
    if log.is_file():
        for line in log.read_text().splitlines():
            record = json.loads(line)
            totals[record["kind"]] = totals.get(record["kind"], 0.0) + record["cpu_s"]
    return f"CPU {totals['build']:.0f} s build, {totals['run']:.0f} s test"


def run_rows(rows, jobs, timing=None):
    failures = 0
    waivers = [row for row in rows if row["waiver"] and not proved_by_tool(row["waiver"])]
    BUILD.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    # The longest runs of the last time start first, so the pool ends together
    last = {}
    kept = {}
    if (BUILD / "results.tsv").exists():
        for line in (BUILD / "results.tsv").read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) >= 4 and fields[3].isdigit():
                last[fields[0]] = int(fields[3])
                kept[fields[0]] = line
    # Without a result of its own, a row is ranked by its test's build and run
    # in the test step, and a row with neither goes first
    estimate = estimated_seconds(rows, timing)
    expected = {row["id"]: last.get(row["id"], estimate.get(row["id"], 10**6)) for row in rows}
    order = sorted(range(len(rows)), key=lambda index: -expected[rows[index]["id"]])
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = dict(zip(order, pool.map(run_one, [rows[index] for index in order])))
    outcomes = [results[index] for index in range(len(rows))]
    lines = {}
    for row, (outcome, detail, seconds) in zip(rows, outcomes):
        note = ""
        if outcome == "survived" and row["waiver"] and not proved_by_tool(row["waiver"]):
            note = f" (waived: {row['waiver']})"
        elif outcome not in ("killed", "equivalent"):
            failures += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {outcome} in {seconds:.0f} s "
              f"({cpu_seconds(row)}): {detail}{note}")
        lines[row["id"]] = "\t".join([row["id"], row["unit"], outcome, f"{seconds:.0f}", detail + note])
    kept.update(lines)
    table = ["\t".join(["id", "unit", "outcome", "seconds", "detail"])]
    table += [kept[key] for key in sorted(kept, key=int)]
    (BUILD / "results.tsv").write_text("\n".join(table) + "\n")
    killed = sum(outcome == "killed" for outcome, _, _ in outcomes)
    proved = sum(outcome == "equivalent" for outcome, _, _ in outcomes)
    print(f"{killed} of {len(rows)} mutants killed, {proved} proved equivalent, {len(waivers)} waived, "
          f"{failures} failing, "
          f"{time.monotonic() - started:.0f} s with {jobs} jobs")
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
    sys.exit(1 if run_rows(rows, args.jobs, args.timing) else 0)


def ci(args):
    if not ENABLED.exists():
        sys.exit(f"missing {ENABLED.relative_to(ROOT)}")
    units = [line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()]
    units = [unit for unit in units if unit]
    rows = read_table(args.table)
    waived = [row for row in rows if row["waiver"] and not proved_by_tool(row["waiver"])]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
    if not units:
        print(f"mutants: no unit is enabled in {ENABLED.relative_to(ROOT)}, nothing to run")
        return
    selected = [row for row in rows if row["unit"] in units]
    for unit in units:
        if not any(row["unit"] == unit for row in selected):
            sys.exit(f"unit {unit} is enabled but has no rows in the table")
    sys.exit(1 if run_rows(selected, args.jobs, args.timing) else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=min(8, len(os.sched_getaffinity(0))))
    parser.add_argument("--timing", type=Path,
                        help="timing log of the test step, which ranks rows that have no result yet")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--control", type=int, help="how many of the N lines are control lines")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    commands.add_parser("ci")
    args = parser.parse_args()
    {"draw": draw, "run": run, "ci": ci}[args.command](args)


if __name__ == "__main__":
    main()
