#!/usr/bin/env python3
"""Merges the Verilator coverage data of the testbench runs into a per-module summary."""
import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
BUILDS = ("small", "large")

# The coverage kinds of a --coverage-line --coverage-user build, by the page prefix of a point
KINDS = {"v_line": "line", "v_branch": "branch", "v_user": "user"}

# A test group's runs, by their model's folder (irb_ecn_small, core_large, top_small)
GROUPS = {
    "unit": lambda model: model.startswith("irb_"),
    "core": lambda model: model.startswith("core_"),
    "top": lambda model: model.startswith("top_"),
}

POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")


class CoverageError(Exception):
    pass


def modules_of(build):
    declared = set()
    for entry in (ROOT / "rtl" / f"irb_{build}.f").read_text().splitlines():
        entry = entry.split("//")[0].strip()
        if entry and not entry.startswith(("+", "-")):
            declared |= set(re.findall(r"^\s*module\s+(\w+)", (ROOT / entry).read_text(), re.MULTILINE))
    return declared


def modules_in_scope(exclude_files, builds=BUILDS):
    """Modules of the builds' file lists, less the exclusions (module and reason per line)."""
    excluded = {}
    for exclude_file in exclude_files:
        for number, line in enumerate(exclude_file.read_text().splitlines(), 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                raise CoverageError(f"{exclude_file.name}:{number}: exclusion of {name} gives no reason")
            excluded[name] = reason.strip()

    unknown = sorted(set(excluded) - set().union(*map(modules_of, BUILDS)))
    if unknown:
        raise CoverageError(f"the exclusions name modules the file lists do not hold: {', '.join(unknown)}")
    declared = set().union(*map(modules_of, builds))
    excluded = {name: reason for name, reason in excluded.items() if name in declared}
    return sorted(declared - set(excluded)), excluded


def run_tool(args):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage is not on PATH")
    done = subprocess.run([tool, *args], capture_output=True, text=True)
    if done.returncode != 0:
        raise CoverageError(f"verilator_coverage {' '.join(args[:2])} failed:\n{done.stderr.strip()}")


def read_points(path):
    """Counts per point, a point being (kind, module, file, line, comment, span, occurrence).

    The point number is left out of the identity because it follows the elaboration, which
    differs between the builds, while file, line and span name the same source in both. Two
    points of one run that share all of these (two conditional operators on one line) are told
    apart by their order of number within their parameterized copy.
    """
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} does not start with a coverage header")

    found = defaultdict(list)
    for number, text in enumerate(lines[1:], 2):
        match = POINT.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line {text[:80]!r}")
        try:
            keys = dict(field.split("\x02", 1) for field in match["keys"].split("\x01") if field)
            prefix, copy = keys["page"].split("/", 1)
            kind = KINDS[prefix]
            source = (keys["f"], int(keys["l"]), keys.get("o", ""), keys.get("S", ""))
            found[(kind, copy, *source)].append((int(keys.get("n", 0)), int(match["count"])))
        except (KeyError, ValueError) as error:
            raise CoverageError(f"{path}:{number}: point without a known page, file or line ({error})")

    points = defaultdict(int)
    for (kind, copy, *source), counts in found.items():
        # Parameterized copies (irb_chan_merge__Pd_D10) count as their source module
        module = copy.split("__", 1)[0]
        for occurrence, (_number, count) in enumerate(sorted(counts)):
            points[(kind, module, *source, occurrence)] += count
    if not points:
        raise CoverageError(f"{path} holds no coverage points")
    return points


def span_lines(span, line):
    if not span:
        return [line]
    found = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        found += range(int(first), int(last or first) + 1)
    return found


def summarize(points):
    """Per module: source lines, branch arms and cover points, each as (hit, total).

    A source line counts as hit when every line, if or else point spanning it was hit. The arms of
    a conditional operator and an implicit else count only as branch arms.
    """
    line_counts = defaultdict(list)
    figures = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "user": [0, 0]})
    for (kind, module, path, line, comment, span, _occurrence), count in points.items():
        if kind == "branch" or kind == "user":
            figures[module][kind][0] += count > 0
            figures[module][kind][1] += 1
        if kind == "line" or (kind == "branch" and span and not comment.startswith("cond")):
            for number in span_lines(span, line):
                line_counts[(module, path, number)].append(count)

    for (module, _path, _number), counts in line_counts.items():
        figures[module]["line"][0] += min(counts) > 0
        figures[module]["line"][1] += 1
    return figures


def fraction(pair):
    hit, total = pair
    return f"{hit:>5} / {total:<5} {100.0 * hit / total:5.1f} %" if total else f"{'none':>21}  "


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


RETURN_ARM = re.compile(r"^\s*(?:\S+\s*:\s*|(?:end\s+)?(?:else\s+)?if\s*\(.*\)\s*)?return\b")


def missed_returns(points):
    """Missed if and case arms whose statement is a function's return, per module.

    Verilator 5.052 never counts such an arm, even when it is taken, so a miss there says nothing.
    """
    sources = {}
    missed = defaultdict(int)
    for (kind, module, path, line, comment, span, _occurrence), count in points.items():
        if count or kind == "user" or not span:
            continue
        if path not in sources:
            sources[path] = Path(path).read_text().splitlines()
        text = sources[path]
        if all(0 < n <= len(text) and RETURN_ARM.match(text[n - 1]) for n in span_lines(span, line)):
            missed[module] += 1
    return missed


def cover_counts(points, in_scope):
    """Hits per cover point, named by module, property and line, and numbered where a loop repeats one."""
    counts = {}
    for (kind, module, _path, line, comment, _span, occurrence), count in points.items():
        if kind == "user" and module in in_scope:
            copy = f", {occurrence + 1}" if occurrence else ""
            counts[(module, f"{comment or 'cover'} (line {line}{copy})")] = count
    return counts


def planned_covers(build):
    """The cover properties that the test plan's coverage table lists, as (unit, property).

    A name written as a bare suffix (``_gf256``) replaces the last part of the name before it.
    GF(256) properties are built only in the large build.
    """
    lines = TEST_PLAN.read_text().splitlines()
    header = next((n for n, text in enumerate(lines) if text.split()[:3] == ["Corner", "Unit", "Cover"]), None)
    if header is None or not lines[header + 1].startswith("="):
        raise CoverageError(f"{TEST_PLAN.name} has no table of cover properties")
    unit_at = lines[header].index("Unit")
    names_at = lines[header].index("Cover")
    planned = set()
    unit = previous = None
    for text in lines[header + 2:]:
        if text.startswith("="):
            break
        unit = text[unit_at:names_at].strip() or unit
        for name in re.findall(r"``(\w+)``", text[names_at:]):
            if name.startswith("_"):
                if previous is None:
                    raise CoverageError(f"{TEST_PLAN.name}: cover property suffix {name} follows no name")
                name = previous.rsplit("_", 1)[0] + name
            previous = name
            planned.add((unit, name))
    if not planned:
        raise CoverageError(f"{TEST_PLAN.name} lists no cover property")
    return {(unit, name) for unit, name in planned if build != "small" or not name.endswith("_gf256")}


def write_summary(path, figures, in_scope, excluded, sources, returns, build=None, covers=None):
    counted = [figures[m] for m in figures if m in in_scope]
    total = {kind: [sum(f[kind][0] for f in counted), sum(f[kind][1] for f in counted)]
             for kind in ("line", "branch", "user")}
    which = f" of the {build} build" if build else " of both builds"
    rows = [f"Coverage of {len(sources)} simulation runs{which}",
            f"Line and branch target {TARGET:.0f} %. Lines are those of procedural code, the only code that "
            "Verilator gives line points, and a line counts as hit when every point spanning it was hit.",
            "",
            f"{'module':<22} {'lines':>23} {'branch arms':>23} {'cover points':>23}"]
    for module in sorted(figures):
        note = "  (excluded)" if module in excluded else ""
        rows.append(f"{module:<22} {fraction(figures[module]['line']):>23} "
                    f"{fraction(figures[module]['branch']):>23} {fraction(figures[module]['user']):>23}{note}")
    rows.append(f"{'total in scope':<22} {fraction(total['line']):>23} {fraction(total['branch']):>23} "
                f"{fraction(total['user']):>23}")
    if not total["user"][1]:
        rows += ["", "The RTL declares no cover property, so there are no cover points to count."]
    if returns:
        rows += ["", f"{sum(returns.values())} of the missed line and branch points are if or case arms that only return "
                 "from a function, which Verilator 5.052 never counts, even when taken: "
                 + ", ".join(f"{module} {count}" for module, count in sorted(returns.items()))]

    if covers:
        rows += ["", "Cover points (hits):"]
        rows += [f"  {module}.{name}: {count}" + ("" if count else "  NOT HIT")
                 for (module, name), count in sorted(covers.items())]

    lowest = sorted((m for m in figures if m in in_scope), key=lambda m: percent(figures[m]["line"]))[:8]
    rows += ["", "Lowest line coverage: " + ", ".join(f"{m} {percent(figures[m]['line']):.1f} %" for m in lowest)]
    if excluded:
        rows += ["", "Not in the scope:"]
        rows += [f"  {module}: {reason}" for module, reason in sorted(excluded.items())]
    rows += ["", "Runs:"] + [f"  {source.name}" for source in sources]
    path.write_text("\n".join(rows) + "\n")
    return total


def check_shards(groups, folder, since):
    """Every shard of each GROUP=N ended and passed, and together the shards ran the group's whole selection.

    A test that runs a simulation fails on its own when the simulation writes no coverage data.
    """
    for entry in groups:
        group, _, count = entry.partition("=")
        if not count.isdigit() or int(count) < 1:
            raise CoverageError(f"--shards takes GROUP=N, not {entry!r}")
        count = int(count)
        totals = set()
        tests = []
        for index in range(1, count + 1):
            path = folder / f"{group}.{index}-of-{count}.txt"
            if not path.is_file() or (since is not None and path.stat().st_mtime < since):
                raise CoverageError(f"shard {index} of {count} of the {group} tests did not end ({path.name})")
            lines = path.read_text().splitlines()
            if len(lines) < 2 or not re.fullmatch(r"tests \d+", lines[0]) or not re.fullmatch(r"status \d+", lines[1]):
                raise CoverageError(f"{path.name} does not begin with the group's test count and the shard's status")
            if lines[1] != "status 0":
                raise CoverageError(f"shard {index} of {count} of the {group} tests failed ({lines[1]}), "
                                    "so the group's coverage is incomplete")
            totals.add(int(lines[0].split()[1]))
            tests += lines[2:]
        if len(totals) != 1 or len(tests) != totals.pop() or len(set(tests)) != len(tests):
            raise CoverageError(f"the {count} shards of the {group} tests do not split one selection exactly")
        if not tests:
            raise CoverageError(f"the shards of the {group} tests selected no test")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=ROOT / "build" / "coverage" / "data",
                        help="folder of the runs' coverage data files")
    parser.add_argument("--build", choices=BUILDS,
                        help="only the runs of this build, against its own file list (default both, merged)")
    parser.add_argument("--out", type=Path,
                        help="folder for merged.dat, summary.txt and annotated/ (default build/coverage, or "
                             "build/coverage/<build> with --build)")
    parser.add_argument("--exclude", type=Path, action="append",
                        help="file of modules left out of the scope, each with its reason (default exclude.txt)")
    parser.add_argument("--since", type=float,
                        help="only the data files written at or after this time (seconds since the epoch)")
    parser.add_argument("--expect", nargs="+", choices=GROUPS, default=[],
                        help="test groups (unit, core, top) that must have left data for the build")
    parser.add_argument("--shards", nargs="+", default=[], metavar="GROUP=N",
                        help="test groups run as N shards (top-large=12), each of which must have ended, passed and "
                             "recorded its tests in build/coverage/shards")
    parser.add_argument("--without-top", action="store_true",
                        help="the top-level tests did not run, so the modules only they reach leave the scope")
    parser.add_argument("--shard-dir", type=Path, default=ROOT / "build" / "coverage" / "shards",
                        help="folder of the shards' test lists (default build/coverage/shards)")
    args = parser.parse_args()
    here = Path(__file__).resolve().parent
    args.exclude = (args.exclude or [here / "exclude.txt"]) + ([here / "top_only.txt"] if args.without_top else [])
    if args.out is None:
        args.out = ROOT / "build" / "coverage" / (args.build or "")

    try:
        # A run's data file is named after its model's folder, which ends in the build (top_small.test_x.1.dat)
        sources = sorted(args.data.glob("*.dat"))
        if args.build:
            sources = [source for source in sources if source.name.split(".", 1)[0].endswith(f"_{args.build}")]
        if args.since is not None:
            sources = [source for source in sources if source.stat().st_mtime >= args.since]
        if not sources:
            raise CoverageError(f"no coverage data files in {args.data}" + (f" for the {args.build} build"
                                                                              if args.build else ""))
        absent = [group for group in args.expect
                  if not any(GROUPS[group](source.name.split(".", 1)[0]) for source in sources)]
        if absent:
            raise CoverageError(f"no coverage data from the {', '.join(absent)} tests"
                                + (f" of the {args.build} build" if args.build else ""))
        check_shards(args.shards, args.shard_dir, args.since)
        in_scope, excluded = modules_in_scope(args.exclude, (args.build,) if args.build else BUILDS)

        # Each run is read here, because the point numbers of one source line differ between builds, so
        # the merged file holds them apart. verilator_coverage also passes lines it cannot read into its output.
        points = defaultdict(int)
        for source in sources:
            for identity, count in read_points(source).items():
                points[identity] += count

        args.out.mkdir(parents=True, exist_ok=True)
        merged = args.out / "merged.dat"
        run_tool(["--write", str(merged), *map(str, sources)])
        annotated = args.out / "annotated"
        shutil.rmtree(annotated, ignore_errors=True)
        run_tool(["--annotate", str(annotated), "--annotate-all", "--annotate-min", "1", str(merged)])

        figures = summarize(points)
        missing = [m for m in in_scope if m not in figures or not figures[m]["line"][1]]
        summary = args.out / "summary.txt"
        covers = cover_counts(points, set(in_scope))
        total = write_summary(summary, figures, in_scope, excluded, sources, missed_returns(points), args.build,
                              covers)
        print(summary.read_text(), end="")
        if missing:
            raise CoverageError(f"no line coverage data for modules in the scope: {', '.join(missing)}")
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2

    short = [f"{kind} coverage below the {TARGET:.0f} % target" for kind in ("line", "branch")
             if percent(total[kind]) < TARGET]
    # Every cover property of the test plan must be in the data, and no other
    try:
        planned = planned_covers(args.build)
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2
    found = {(module, name.split(" (line", 1)[0]) for module, name in covers}
    short += [f"cover property {unit}.{name} of the test plan is not in the data" for unit, name in sorted(planned - found)]
    short += [f"cover property {unit}.{name} is not in the test plan" for unit, name in sorted(found - planned)]
    # The test plan's cover points must exist and every one must be hit
    hit, points = total["user"]
    if not points:
        short.append("no cover points, because the RTL declares no cover property")
    elif hit < points:
        short.append(f"{points - hit} of {points} cover points not hit")
    for problem in short:
        print(f"coverage: {problem}", file=sys.stderr)
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
