#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table, mutants.csv.

Lines come from the units, every rtl/*.sv file except packages (rtl/cfg and rtl/models are left
out too). A line is a candidate when it holds one statement of logic (an assignment, assign,
return, if or case, or a port connection with an expression) outside the assertion block, and at
least one operator below applies to it. GNU shuf, fed from a SHAKE-256 stream of a fixed seed,
orders all candidates of every unit in one draw, and we take control and datapath lines in that
order until each has its half. The same stream, keyed by row, then picks the operator and the
site on the line.

A line is control when it is an if or case condition, or when one of its names holds one of
CONTROL_WORDS (valid, ready, state, count and so on). Every other line is datapath.

Another coreutils version may shuffle differently, so the table, not a new draw, is the record.
The first draw writes the table. Later draws (--add N) only append rows, on lines not yet in it,
and --since REV limits a draw to the lines that git diff finds new or changed since REV.
"""
import argparse
import csv
import hashlib
import io
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from run import neighbours

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = Path(__file__).resolve().parent / "mutants.csv"
UNIT_TESTS = ROOT / "dv" / "tests" / "unit"

SEED = "irbid-ldpc mutants"
ROWS = 30
COLUMNS = ["id", "file", "line", "operator", "kind", "test", "old", "new", "waiver", "above", "below"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a copy",
    "# of the tree, never to the tree itself, to check that the named test catches it.",
    "# Rows dN-xx are drawn by dv/mutants/draw.py, and rows pN-xx are placed by hand on logic that a",
    "# draw is unlikely to reach, such as a forwarding path. Rows are only appended, and a row is removed",
    "# only when its mutant does not build or its line is gone. A waived survivor gives its reason in 'waiver'.",
    "# A test named with [small] or [large] runs on that build, any other on run.py's --build.",
    "# 'above' and 'below' are the nearest lines of code around the row's line, so that run.py still",
    "# finds a common statement after edits elsewhere in its file.",
    "# Rows caught by a unit test run in CI (make mutants), and the rows caught by a decoder-core or",
    "# top-level test run with make mutants-all.",
]

# Fixed operator list, in the order they are offered
OPERATORS = ["compare", "arith", "logic", "negate", "const", "ternary", "index"]

CONTROL_WORDS = (
    "valid", "ready", "state", "count", "cnt", "enable", "busy", "full", "empty", "done", "start",
    "stop", "req", "gnt", "grant", "ack", "fire", "push", "pop", "ptr", "pend", "last", "first",
    "flight", "credit", "idle", "hit", "room", "issue", "stall", "rst", "en",
)

COMPARE_SWAP = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
ARITH_SWAP = {"+": "-", "-": "+"}
LOGIC_SWAP = {"&&": "||", "||": "&&", "&": "|", "|": "&"}

DECL = re.compile(
    r"^(input|output|inout|parameter|localparam|typedef|import|module|endmodule|function|"
    r"endfunction|task|endtask|package|genvar|logic|wire|reg|bit|int|integer|byte|enum|struct|"
    r"always|always_ff|always_comb|always_latch|initial|for|while|begin|end|endcase|endgenerate|"
    r"generate|default:\s*begin)\b")
# "type [range] name [dims];" and member lists
DECL_SHAPE = re.compile(r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[,;]\s*$")
STATEMENT = re.compile(
    r"^((end\s+)?else\s+)?(if\s*\(|case\s*\(|unique\s+case|priority\s+case|assign\b|return\b|"
    r"\.\w+\s*\(|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*\s*(<=|=)[^=]|[A-Z_][A-Z0-9_]*\s*:\s*\S)")

TOKEN = re.compile(
    r"\s+|(?P<num>\d*'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d+)|(?P<id>[A-Za-z_$][\w$]*)|"
    r"(?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|->|=>|&&|\|\||\+:|-:|\+\+|--|::|[-+*/%<>=!&|^~?:;,.#@'])|"
    r"(?P<open>[(\[{])|(?P<close>[)\]}])|(?P<other>.)")


class Tok:
    def __init__(self, kind, text, start, end):
        self.kind, self.text, self.start, self.end = kind, text, start, end
        self.paren = 0       # depth of ( and {
        self.bracket = 0     # depth of [
        self.cast = False    # inside a cast width such as (W + 1)'(x)


def tokenize(code):
    toks = []
    for m in TOKEN.finditer(code):
        if m.group(0).isspace():
            continue
        kind = m.lastgroup
        toks.append(Tok(kind, m.group(0), m.start(), m.end()))

    # Depths, and groups that form a cast width
    stack = []
    for i, t in enumerate(toks):
        t.paren = sum(1 for s in stack if s[0] in "({")
        t.bracket = sum(1 for s in stack if s[0] == "[")
        if t.kind == "open":
            stack.append((t.text, i))
        elif t.kind == "close" and stack:
            opener, first = stack.pop()
            t.paren = sum(1 for s in stack if s[0] in "({")
            t.bracket = sum(1 for s in stack if s[0] == "[")
            if opener == "(" and i + 1 < len(toks) and toks[i + 1].text == "'":
                for inner in toks[first:i + 1]:
                    inner.cast = True
    return toks


def operand_end(t):
    return t.kind in ("num", "id") or t.text in (")", "]", "}")


def is_constant_expr(text):
    """True when text names no signal: parameters are upper case, signals lower case."""
    return not re.search(r"\b[a-z_][a-z0-9_]*\b(?!')", re.sub(r"\d*'[sS]?[bdhoBDHO][\w?]+|\$\w+", "", text))


def bump_constant(text):
    """The constant one away from text, keeping its size; None when there is none."""
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    if text.isdigit():
        return str(int(text) + 1)
    m = re.fullmatch(r"(\d*)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)", text)
    if not m:
        return None
    size, signed, base, digits = m.groups()
    radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
    value = int(digits.replace("_", ""), radix)
    width = int(size) if size else 32
    value = value + 1 if value + 1 < (1 << width) else value - 1
    if value < 0:
        return None
    digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x"), 8: format(value, "o")}[radix]
    return f"{size}'{signed}{base}{digits}"


def sites(code, in_ff, genvars=()):
    """Every (operator, start, end, replacement) of one line of code."""
    toks = tokenize(code)
    found = []
    nba_seen = False

    # Indices move on the right-hand side only, so that no mutant adds a driver
    rhs = 0
    for t in toks:
        if t.paren == 0 and t.bracket == 0 and (t.text == "=" or t.text == "<=" and in_ff):
            rhs = t.end
            if t.text == "<=":
                break
    if re.match(r"\s*\.o_", code):
        rhs = len(code)
    for i, t in enumerate(toks):
        prev = toks[i - 1] if i else None
        nxt = toks[i + 1] if i + 1 < len(toks) else None
        plain = t.bracket == 0 and not t.cast

        # The first <= at depth zero of a clocked block is the assignment
        if t.text == "<=" and in_ff and t.paren == 0 and not nba_seen:
            nba_seen = True
            continue
        binary = prev is not None and operand_end(prev)

        if t.kind == "op" and t.text in COMPARE_SWAP and plain and binary:
            found.append(("compare", t.start, t.end, COMPARE_SWAP[t.text]))
        elif t.kind == "op" and t.text in ARITH_SWAP and plain and binary:
            found.append(("arith", t.start, t.end, ARITH_SWAP[t.text]))
        elif t.kind == "op" and t.text in LOGIC_SWAP and plain and binary:
            found.append(("logic", t.start, t.end, LOGIC_SWAP[t.text]))
        elif t.kind == "num" and plain:
            # Sizes of casts and replications stay
            if nxt is not None and nxt.text in ("'", "{"):
                continue
            if prev is not None and prev.text == "#":
                continue
            new = bump_constant(t.text)
            if new is not None:
                found.append(("const", t.start, t.end, new))
        elif t.kind == "id" and t.text == "if" and nxt is not None and nxt.text == "(":
            close = matching(toks, i + 1)
            if close is not None:
                cond = code[toks[i + 1].end:toks[close].start]
                if not is_constant_expr(cond):
                    found.append(("negate", toks[i + 1].start, toks[close].end, f"(!({cond}))"))
        elif t.kind == "op" and t.text == "?" and plain:
            swap = ternary_swap(code, toks, i)
            if swap:
                found.append(("ternary",) + swap)
        elif t.kind == "open" and t.text == "[" and prev is not None and prev.kind == "id" and t.start >= rhs:
            close = matching(toks, i)
            # A genvar index past the end would only fail to elaborate
            name = toks[i + 1].text if i + 1 < len(toks) else ""
            if close == i + 2 and re.fullmatch(r"[a-z_]\w*", name) and name not in genvars:
                found.append(("index", toks[i + 1].start, toks[i + 1].end, f"{name} + 1'b1"))
    return found


def matching(toks, i):
    depth = 0
    for j in range(i, len(toks)):
        if toks[j].kind == "open":
            depth += 1
        elif toks[j].kind == "close":
            depth -= 1
            if depth == 0:
                return j
    return None


def ternary_swap(code, toks, q):
    """Swaps the arms of the one ternary at toks[q]; None unless both arms end on this line."""
    level = (toks[q].paren, toks[q].bracket)
    colon = None
    for j in range(q + 1, len(toks)):
        t = toks[j]
        if (t.paren, t.bracket) == level:
            if t.text == "?":
                return None
            if t.text == ":":
                colon = j
                break
    if colon is None:
        return None
    end = None
    for j in range(colon + 1, len(toks)):
        t = toks[j]
        if t.kind == "close" and (t.paren, t.bracket) < level or t.paren < level[0]:
            end = j
            break
        if (t.paren, t.bracket) == level and t.text in (";", ",", "?", ":"):
            if t.text in ("?", ":"):
                return None
            end = j
            break
    if end is None:
        return None
    yes = code[toks[q].end:toks[colon].start].strip()
    no = code[toks[colon].end:toks[end].start].strip()
    if not yes or not no or yes == no:
        return None
    return toks[q].start, toks[end].start, f"? {no} : {yes}"


def condition(text):
    """The text inside the parenthesis that text begins with."""
    toks = tokenize(text)
    close = matching(toks, 0)
    return text[1:toks[close].start] if close is not None else text


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def candidates(path):
    """Yields (line number, text, kind, sites) of one unit."""
    lines = path.read_text().splitlines()
    genvars = set(re.findall(r"\bgenvar\s+(\w+)", path.read_text()))
    skip_depth = 0       # inside `ifndef SYNTHESIS
    ifdef_depth = 0
    block_comment = False
    ff_depth = None
    for number, raw in enumerate(lines, 1):
        code = raw
        if block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            block_comment = False
        if "/*" in code:
            block_comment = "*/" not in code.split("/*", 1)[1]
            code = code.split("/*", 1)[0]
        code = strip_comment(code)
        stripped = code.strip()

        # Assertions stay out
        if stripped.startswith(("`ifdef", "`ifndef")):
            ifdef_depth += 1
            if skip_depth or re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
                skip_depth += 1
            continue
        if stripped.startswith("`endif"):
            ifdef_depth -= 1
            if skip_depth:
                skip_depth -= 1
            continue
        if skip_depth or stripped.startswith("`"):
            continue

        # Clocked blocks, for telling <= apart
        words = re.findall(r"\b(begin|end|always_ff)\b", stripped)
        in_ff = ff_depth is not None
        if "always_ff" in words:
            ff_depth = 0
            in_ff = True
        if ff_depth is not None:
            ff_depth += words.count("begin") - words.count("end")
            if ff_depth <= 0 and ("always_ff" not in words or stripped.endswith(";")):
                ff_depth = None

        if not stripped or '"' in stripped or "assert" in stripped or "$" in stripped.replace("$clog2", ""):
            continue
        body = re.sub(r"^end\s+", "", stripped)
        if DECL.match(body) or DECL_SHAPE.match(body) or not STATEMENT.match(body):
            continue
        if body.startswith(".") and is_constant_expr(body.split("(", 1)[1]):
            continue
        # Parameters and enum values are upper case
        if re.match(r"^[A-Z][A-Z0-9_]*\s*=", body):
            continue
        # Generate conditions on parameters stay
        cond = re.match(r"^(else\s+)?if\s*(\(.*)", body)
        if cond and is_constant_expr(condition(cond.group(2))):
            continue
        found = sites(code, in_ff, genvars)
        if not found:
            continue
        yield number, raw, classify(body), found


def classify(body):
    if re.match(r"^(else\s+)?(if|case|unique\s+case|priority\s+case)\b", body):
        return "control"
    for name in re.findall(r"[A-Za-z_]\w*", body):
        parts = name.lower().split("_")
        if any(word in parts or (len(word) > 3 and word in name.lower()) for word in CONTROL_WORDS):
            return "control"
    return "datapath"


def units():
    return sorted(p for p in RTL.glob("*.sv") if not p.name.endswith("_pkg.sv"))


# Which test catches a unit's faults

def instances():
    graph = {}
    for path in units():
        text = path.read_text()
        graph[path.stem] = set(re.findall(r"^\s*(irb_\w+)\s*(?:#|\w+\s*\()", text, re.M)) - {path.stem}
    return graph


def below(graph, top):
    seen, todo = set(), [top]
    while todo:
        name = todo.pop()
        if name not in seen:
            seen.add(name)
            todo += graph.get(name, ())
    return seen


# Files seen only by the top-level tests
TOP_TESTS = {"irb_host": "test_host.py", "irb_core_ts": "test_latency.py"}


def owner_test(graph, unit):
    """The unit's own test, else the first unit test above it, else the core or top test."""
    own = UNIT_TESTS / f"test_{unit.removeprefix('irb_')}.py"
    if own.is_file():
        return own.relative_to(ROOT).as_posix()
    for test in sorted(UNIT_TESTS.glob("test_*.py")):
        top = "irb_" + test.stem.removeprefix("test_")
        if top in graph and unit in below(graph, top):
            return test.relative_to(ROOT).as_posix()
    if unit in below(graph, "irb_core"):
        return "dv/tests/core/test_core.py"
    for prefix, test in TOP_TESTS.items():
        if unit.startswith(prefix):
            return f"dv/tests/top/{test}"
    return "dv/tests/top/test_decode.py"


# Drawing

def stream(label, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(prefix="irb_mut_", delete=False)
    handle.write(hashlib.shake_256(f"{SEED} {label}".encode()).digest(size))
    handle.close()
    return handle.name


def shuf(items, label):
    source = stream(label)
    try:
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    finally:
        Path(source).unlink()
    return result.stdout.splitlines()


def read_table():
    if not TABLE.is_file():
        return []
    rows = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_table(rows):
    # The whole table is formed before the file is opened, so a bad row leaves the old table intact
    text = io.StringIO()
    writer = csv.DictWriter(text, COLUMNS, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    TABLE.write_text("\n".join(HEADER) + "\n" + text.getvalue())


def changed_lines(since):
    """Lines of each unit that are new or changed since the revision `since`, by git diff."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", since, "--", "rtl"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    lines = {}
    current = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and current:
            first = int(hunk.group(1))
            size = 1 if hunk.group(2) is None else int(hunk.group(2))
            lines.setdefault(current, set()).update(range(first, first + size))
    return lines


def draw(count, draw_index, taken, since=None):
    graph = instances()
    scope = changed_lines(since) if since else None
    pool = {}
    for path in units():
        rel = path.relative_to(ROOT).as_posix()
        for number, raw, kind, found in candidates(path):
            if scope is not None and number not in scope.get(rel, ()):
                continue
            if (rel, str(number)) not in taken:
                pool[f"{rel}:{number}"] = (rel, number, raw, kind, found)

    want = {"control": count - count // 2, "datapath": count // 2}
    picked = []
    for key in shuf(sorted(pool), f"draw {draw_index} lines"):
        rel, number, raw, kind, found = pool[key]
        if want[kind] > 0:
            want[kind] -= 1
            picked.append(pool[key])
    if any(want.values()):
        sys.exit(f"draw: too few candidate lines, {want} short")

    rows = []
    for rel, number, raw, kind, found in picked:
        above, below = neighbours((ROOT / rel).read_text().splitlines(), number - 1)
        ops = [op for op in OPERATORS if any(site[0] == op for site in found)]
        op = shuf(ops, f"draw {draw_index} {rel}:{number} operator")[0]
        choices = [site for site in found if site[0] == op]
        index = int(shuf([str(n) for n in range(len(choices))], f"draw {draw_index} {rel}:{number} site")[0])
        _, start, end, new = choices[index]
        unit = Path(rel).stem
        rows.append({
            "file": rel,
            "line": number,
            "operator": op,
            "kind": kind,
            "test": owner_test(graph, unit),
            "old": raw.strip(),
            "new": (raw[:start] + new + raw[end:]).strip(),
            "waiver": "",
            "above": above,
            "below": below,
        })
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--add", type=int, metavar="N", help="append N rows to an existing table")
    parser.add_argument("--print", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines new or changed since the git revision REV")
    args = parser.parse_args()

    if args.print:
        for path in units():
            for number, raw, kind, found in candidates(path):
                print(f"{path.name}:{number}: {kind:8} {sorted({s[0] for s in found})} {raw.strip()}")
        return

    rows = read_table()
    if rows and not args.add:
        sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists; later draws only add rows (--add N)")
    count = args.add or ROWS
    draws = {row["id"].split("-")[0] for row in rows if row["id"].startswith("d")}
    draw_index = len(draws) + 1
    taken = {(row["file"], row["line"]) for row in rows}
    new = draw(count, draw_index, taken, args.since)
    for n, row in enumerate(new, 1):
        row["id"] = f"d{draw_index}-{n:02d}"
    write_table(rows + new)
    print(f"draw {draw_index}: {len(new)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
