#!/usr/bin/env python3
"""Runs rows of the mutant table, each on its own copy of the tree.

A row's copy gets its one-line change and then the row's test on one build. Each test also runs
once on an unchanged copy first, because a kill means nothing when the test fails anyway, unless
the caller has just run it on the unchanged tree (--no-baselines). Results, with the tests
that failed on each killed row, go to <out>/results.csv. The exit code is nonzero when a row survives without a waiver, does not
build, has lost its line or runs out of wall-clock time, or when a baseline fails. A survivor whose
note says it is proved equivalent (make equiv) is reported as proved and is not counted as waived.
The rows of known.txt, which survive every test and could not be proved equivalent, are left out
of the --eligible and --units runs and run with --known, as failing tests are marked known_issue.
"""
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.csv"
ELIGIBLE = HERE / "eligible.txt"
KNOWN = HERE / "known.txt"
COPIED = ("rtl", "dv", "sw", "Makefile", "pytest.ini")
WAIVERS_MAX = 2


def read_known():
    """Rows that survive, are neither killed nor proved, and are listed in the README's known issues."""
    known = {}
    for line in KNOWN.read_text().splitlines() if KNOWN.is_file() else []:
        line = line.split("#", 1)[0].strip()
        if line:
            row_id, _, reason = line.partition(" ")
            known[row_id] = reason.strip()
    return known


def proved(row):
    """A survivor whose note gives its equivalence proof, which make equiv runs; it is no waiver."""
    return row["waiver"].strip().startswith("proved equivalent")


def read_table():
    rows = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows))


def unit_of(test):
    """dv/tests/unit/test_dma.py is unit dma, dv/tests/core/test_core.py is core."""
    return Path(test.split("[", 1)[0]).stem.removeprefix("test_")


def test_and_build(test, default):
    """A test named as dv/tests/unit/test_sched.py[large] runs on that build, any other on the default."""
    path, _, build = test.partition("[")
    return path, build.rstrip("]") or default


def selection(test, build):
    # Unit tests are named test_x[small], core and top tests test_x[small-case]
    return f"[{build}]" if "/unit/" in test else f"{build}-"


def read_eligible():
    units = []
    for line in ELIGIBLE.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.append(line)
    return units


def make_copy(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", ".pytest_cache", "sim_build", "results.xml", "*.pyc")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, dest / name, ignore=ignore)
        else:
            shutil.copy2(source, dest / name)


def code_of(text):
    return text.split("//", 1)[0].strip()


def neighbours(lines, index):
    """The nearest line of code above and below lines[index], comments and blank lines skipped."""
    above = next((code_of(lines[i]) for i in range(index - 1, -1, -1) if code_of(lines[i])), "")
    below = next((code_of(lines[i]) for i in range(index + 1, len(lines)) if code_of(lines[i])), "")
    return above, below


def locate(lines, row):
    """Index of the row's line, None when it is gone or cannot be told apart from another.

    Of the lines that hold the row's old text we take the one whose neighbouring lines of code
    match the row's 'above' and 'below' best, and the recorded line number only breaks a tie.
    A common statement such as a reset branch thus survives edits elsewhere in its file. A row
    without context keeps the older rule: its recorded line, or the one line with its old text.
    """
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    recorded = int(row["line"]) - 1
    context = (row.get("above") or "", row.get("below") or "")
    if not any(context):
        if recorded in matches:
            return recorded
        return matches[0] if len(matches) == 1 else None

    def score(index):
        return sum(seen == want for seen, want in zip(neighbours(lines, index), context) if want)

    best = max((score(i) for i in matches), default=0)
    if best == 0:
        return matches[0] if len(matches) == 1 else None
    tied = [i for i in matches if score(i) == best]
    if len(tied) == 1:
        return tied[0]
    return recorded if recorded in tied else None


def apply(dest, row):
    """Changes the row's line in the copy; False when its old text is gone or no longer unique."""
    path = dest / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = text[len(text.rstrip("\r\n")):]
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True


def built(dest):
    """True when a simulator binary came out of the copy's build."""
    sim = dest / "build" / "sim"
    return sim.is_dir() and any(p.is_file() and os.access(p, os.X_OK) and p.name.startswith("irb_")
                                for d in sim.iterdir() if d.is_dir() for p in d.iterdir())


def run_test(dest, test, build, timeout, case=None):
    """Returns (outcome, seconds) with outcome passed, failed, build error or timeout."""
    select = selection(test, build) + (f" and {case}" if case else "")
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", test, "-k", select]
    # A copy builds plain models even when the caller runs with coverage on
    env = {name: value for name, value in os.environ.items() if name != "IRB_COVERAGE"}
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    began = time.time()
    with (dest / "run.log").open("w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        proc = subprocess.Popen(command, cwd=dest, stdout=log, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "timeout", time.time() - began
    seconds = time.time() - began
    if code == 0:
        return "passed", seconds
    if code == 5:
        return "no tests", seconds
    return ("failed" if built(dest) else "build error"), seconds


FAILED_COCOTB = re.compile(r"\b(test_\w+)\.(\w+) failed\b")
FAILED_PYTEST = re.compile(r"^FAILED (\S+)", re.MULTILINE)


def caught_by(dest):
    """The tests that failed in a copy's run, from its log: cocotb test names, else pytest's."""
    log = dest / "run.log"
    if not log.is_file():
        return ""
    text = log.read_text(errors="replace")
    names = [f"{module}.{test}" for module, test in FAILED_COCOTB.findall(text)] or FAILED_PYTEST.findall(text)
    return " ".join(dict.fromkeys(names))


def tidy(dest, keep):
    if keep:
        return
    for item in dest.iterdir():
        if item.name != "run.log":
            shutil.rmtree(item) if item.is_dir() else item.unlink()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    picks = parser.add_mutually_exclusive_group()
    picks.add_argument("--eligible", action="store_true", help=f"rows of the units in {ELIGIBLE.name}")
    picks.add_argument("--units", help="comma-separated units, named as their tests (dma, core, host)")
    picks.add_argument("--ids", help="comma-separated row ids")
    picks.add_argument("--known", action="store_true", help=f"the known survivors of {KNOWN.name}")
    parser.add_argument("--scope", default="all", choices=("all", "unit"),
                        help="unit: only rows whose catching test is a unit test")
    parser.add_argument("--build", default="small", choices=("small", "large"))
    parser.add_argument("--jobs", type=int, default=4, help="copies run at once (default 4)")
    parser.add_argument("--timeout", type=float, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--out", default="build/mutants", help="copies and results (default build/mutants)")
    parser.add_argument("--keep", action="store_true", help="keep the copies after their runs")
    parser.add_argument("--no-baselines", action="store_true",
                        help="skip the runs on unchanged copies, because the caller has just passed every "
                             "selected row's test on this tree (make mutants runs after make unit)")
    parser.add_argument("--locate", action="store_true", help="only report where each selected row's line is")
    parser.add_argument("--test", help="run the selected rows against this test file instead of their own")
    parser.add_argument("--case", help="only the decoder-core or top-level cases that match this pytest -k expression")
    args = parser.parse_args()

    rows = read_table()
    waived = [row["id"] for row in rows if row["waiver"].strip() and not proved(row)]
    known = read_known()
    if args.known and not known:
        print(f"mutants: {KNOWN.name} lists no known survivor, so there is nothing to run", flush=True)
        sys.exit(0)
    if args.known:
        rows = [row for row in rows if row["id"] in known]
    elif args.eligible:
        units = set(read_eligible())
        rows = [row for row in rows if unit_of(row["test"]) in units]
    elif args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if unit_of(row["test"]) in units]
    elif args.ids:
        ids = args.ids.split(",")
        unknown = set(ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"mutants: no rows {sorted(unknown)}")
        rows = [row for row in rows if row["id"] in ids]
    if args.eligible or args.units:
        for row_id in sorted(known):
            print(f"mutants: {row_id} left out, a known survivor: {known[row_id]}", flush=True)
        rows = [row for row in rows if row["id"] not in known]
    if args.scope == "unit":
        rows = [row for row in rows if "/unit/" in row["test"]]
    if not rows:
        sys.exit("mutants: no rows selected")
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]

    if args.locate:
        lost = 0
        for row in rows:
            path = ROOT / row["file"]
            lines = path.read_text().splitlines() if path.is_file() else []
            index = locate(lines, row)
            lost += index is None
            where = "gone" if index is None else f"line {index + 1}"
            print(f"{row['id']:6} {row['file']}:{row['line']} {where}")
        sys.exit(1 if lost else 0)

    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    tests = [] if args.no_baselines else sorted({test_and_build(row["test"], args.build) for row in rows})
    print(f"mutants: {len(rows)} rows, {len(tests)} baselines, {args.jobs} at a time, {args.build} build "
          "unless a row names another", flush=True)

    def baseline(test_build):
        test, build = test_build
        dest = out / f"base-{unit_of(test)}-{build}"
        make_copy(dest)
        outcome, seconds = run_test(dest, test, build, args.timeout, args.case)
        tidy(dest, args.keep)
        print(f"  baseline {unit_of(test):10} {build:5} {outcome:12} {seconds:7.0f} s", flush=True)
        return f"{test}[{build}]", outcome, seconds

    def mutant(row):
        dest = out / row["id"]
        make_copy(dest)
        if not apply(dest, row):
            tidy(dest, False)
            result, seconds = "line gone", 0.0
        else:
            outcome, seconds = run_test(dest, *test_and_build(row["test"], args.build), args.timeout, args.case)
            result = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
            if result == "survived" and row["waiver"].strip():
                result = "proved" if proved(row) else "waived"
            tidy(dest, args.keep)
        caught = caught_by(dest) if result == "killed" else ""
        print(f"  {row['id']:6} {unit_of(row['test']):10} {result:12} {seconds:7.0f} s  "
              f"{row['file']}:{row['line']}  {caught}".rstrip(), flush=True)
        return row, result, seconds, caught

    began = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_jobs = [pool.submit(baseline, test) for test in tests]
        row_jobs = [pool.submit(mutant, row) for row in rows]
        bases = [job.result() for job in base_jobs]
        results = [job.result() for job in row_jobs]
    wall = time.time() - began

    with (out / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "operator", "kind", "result", "seconds", "caught_by"])
        for row, result, seconds, caught in results:
            writer.writerow([row["id"], unit_of(row["test"]), row["file"], row["line"], row["operator"],
                             row["kind"], result, f"{seconds:.0f}", caught])

    counts = {}
    for _, result, _, _ in results:
        counts[result] = counts.get(result, 0) + 1
    print("mutants: " + ", ".join(f"{n} {name}" for name, n in sorted(counts.items()))
          + f" in {wall:.0f} s wall; results in {(out / 'results.csv').relative_to(ROOT)}")

    problems = [f"{test}: baseline {outcome}" for test, outcome, _ in bases if outcome != "passed"]
    problems += [f"{row['id']}: {result}" for row, result, _, _ in results
                 if result not in ("killed", "waived", "proved")]
    if len(waived) > WAIVERS_MAX:
        problems.append(f"{len(waived)} rows waived, at most {WAIVERS_MAX} may be")
    for problem in problems:
        print(f"mutants: {problem}", file=sys.stderr)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
