#!/usr/bin/env python3
"""Code compiler for the team's codes.

Every code has a staircase parity part and information columns placed at
random (fixed seeds) without 4-cycles. Each build gets its own bank
assignment and row order, and the order is found by simulated annealing on
the planner's iteration cost.

The rows of C64[142,71] and C256[106,53] have weight 4 and their information
columns weight 2, except one column of weight 3 that makes the edge counts
meet. For C64[378,197] we keep every information column at weight 2, which
gives 150 rows of weight 4 and 31 of weight 5. Weight-2 columns suit codes of
this length over GF(64), and with dc_max at 5 L_row stays at 112. A column of
weight 2 then needs 224 cycles per iteration against the 828-cycle issue
bound of the large build, and each row shares columns with only four or five
others, so the interlock costs nothing at the 1,000-cycle target.

The search starts from a stride order (natural row r at position r * s mod M,
s about 0.4 M), which puts staircase neighbours far apart. The two rows of a
weight-2 information column are drawn at least 0.38 M apart in that order, so
rows that share a column are about L_row apart in time on every build. A
weight-3 column closes a triangle of rows, which costs at least 3 L_row per
iteration whatever the order. That is 384 cycles for C256[106,53], still
under its 450-cycle target.

The test codes of row weight 6 to 8 fill every posterior bank with one row,
which greedy colouring rarely manages, so their banks are part of the
construction. Parity columns alternate over banks 0 and 1, and each other
bank takes one information column of every row, of weight 3 (a few of 4).
These codes have no cost target. The _inorder tables keep the natural row
order, in which each row waits for the write-back of the row before it, so
one iteration takes exactly M L_row and the top-level test reads L_row from
the record's timestamps.

C64[101,51] is a test code of odd length for the small build, so that its
GF(64) HARQ records end in half a memory beat.
"""

import argparse
import json
import math
import random
import sys
from dataclasses import dataclass
from pathlib import Path

import galois
import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))

from irbmodel import codes, params, planner  # noqa: E402

GENERATED_BY = "dv/codes/irb_codegen.py"
PLACE_ATTEMPTS = 500
BANK_ATTEMPTS = 200
SEARCH_ITERATIONS = 3
CHECK_ITERATIONS = 20
CHECK_WORDS = 32
SEARCH_STEPS = 20000
SPREAD = 0.38


@dataclass(frozen=True)
class Code:
    q: int
    n: int
    k: int
    row_weight: int
    p: int
    dmax: int
    offset: int
    scale: int
    seed: int
    banked: bool = False

    @property
    def m(self):
        return self.n - self.k


CODES = {
    "c64_142": Code(q=64, n=142, k=71, row_weight=4, p=8, dmax=40, offset=8, scale=29, seed=142),
    "c64_378": Code(q=64, n=378, k=197, row_weight=4, p=8, dmax=40, offset=1, scale=29, seed=378),
    "c256_106": Code(q=256, n=106, k=53, row_weight=4, p=9, dmax=70, offset=3, scale=29, seed=106),
    "c64_w6": Code(q=64, n=112, k=64, row_weight=6, p=8, dmax=40, offset=8, scale=29, seed=606, banked=True),
    "c64_w7": Code(q=64, n=105, k=65, row_weight=7, p=8, dmax=40, offset=8, scale=29, seed=707, banked=True),
    "c64_w8": Code(q=64, n=118, k=78, row_weight=8, p=8, dmax=40, offset=8, scale=29, seed=808, banked=True),
    "c256_w8": Code(q=256, n=92, k=60, row_weight=8, p=9, dmax=70, offset=3, scale=29, seed=2568, banked=True),
    "c64_101": Code(q=64, n=101, k=51, row_weight=4, p=8, dmax=40, offset=8, scale=29, seed=101),
}

# Table name, code, build and iteration cost target
TABLES = [
    ("c64_142_small", "c64_142", "small", 720),
    ("c64_142_large", "c64_142", "large", None),
    ("c64_378_large", "c64_378", "large", 1000),
    ("c256_106_large", "c256_106", "large", 450),
    ("c64_w6_small", "c64_w6", "small", None),
    ("c64_w6_inorder_small", "c64_w6", "small", None),
    ("c64_w7_large", "c64_w7", "large", None),
    ("c64_w8_large", "c64_w8", "large", None),
    ("c64_w8_inorder_large", "c64_w8", "large", None),
    ("c256_w8_large", "c256_w8", "large", None),
    ("c256_w8_inorder_large", "c256_w8", "large", None),
    ("c64_101_small", "c64_101", "small", None),
]

# Tables left in the natural row order, where every row shares a parity column with the row before it
IN_ORDER = {"c64_w6_inorder_small", "c64_w8_inorder_large", "c256_w8_inorder_large"}


def place_info(code, rng):
    m, k = code.m, code.k

    # Information edges per row and column
    need = [code.row_weight - 2] * m
    need[0] += 1
    extra = 2 * k - sum(need)
    for row in rng.sample(range(m), max(extra, 0)):
        need[row] += 1
    weight = [2] * k
    for col in rng.sample(range(k), max(-extra, 0)):
        weight[col] += 1

    for _ in range(PLACE_ATTEMPTS):
        placed = try_place(need, weight, rng)
        if placed:
            return placed
    raise RuntimeError("no 4-cycle-free information placement found")


def stride_of(m):
    stride = round(0.4 * m)
    while math.gcd(stride, m) != 1:
        stride += 1
    return stride


def try_place(need, weight, rng):
    m = len(need)
    left = list(need)
    stride = stride_of(m)

    def far(a, b, fraction):
        distance = (a - b) * stride % m
        return min(distance, m - distance) >= fraction * m

    # Staircase rows r and r + 1 already share parity column K + r
    linked = [set() for _ in range(m)]
    for row in range(1, m):
        linked[row].add(row - 1)
        linked[row - 1].add(row)

    rows_of = [None] * len(weight)
    for col in sorted(range(len(weight)), key=lambda j: (-weight[j], rng.random())):
        # Three rows cannot all sit 0.38 M apart on the circle, so a heavier column spreads less
        fraction = SPREAD if weight[col] == 2 else 0.3
        candidates = [row for row in range(m) if left[row] > 0]
        rng.shuffle(candidates)
        candidates.sort(key=lambda row: -left[row])
        chosen = []
        for row in candidates:
            if all(row not in linked[other] and far(row, other, fraction) for other in chosen):
                chosen.append(row)
                if len(chosen) == weight[col]:
                    break
        if len(chosen) < weight[col]:
            return None
        for row in chosen:
            left[row] -= 1
            linked[row].update(other for other in chosen if other != row)
        rows_of[col] = chosen
    return rows_of


def build_code(code):
    rng = random.Random(code.seed)
    field = galois.GF(code.q)
    rows_of = place_info(code, rng)

    natural = [[] for _ in range(code.m)]
    for col, rows in enumerate(rows_of):
        for row in rows:
            natural[row].append(col)
    for row in range(code.m):
        natural[row] += [code.k + row - 1, code.k + row] if row else [code.k]
        natural[row].sort()

    # Coefficients and inverses
    h = [[rng.randrange(1, code.q) for _ in cols] for cols in natural]
    hinv = [[int(field(x) ** -1) for x in coeffs] for coeffs in h]
    return natural, h, hinv


def group_rows(rows, sizes, linked, far, rng):
    """Splits rows into groups of the given sizes, no two linked and every pair far apart."""
    groups = [[] for _ in sizes]
    order = list(rows)
    rng.shuffle(order)
    order.sort(key=lambda row: -len(linked[row]))
    for row in order:
        fits = [n for n, group in enumerate(groups) if len(group) < sizes[n]
                and all(row not in linked[other] and far(row, other) for other in group)]
        if not fits:
            return None
        groups[rng.choice(fits)].append(row)
    for group in groups:
        for row in group:
            linked[row].update(other for other in group if other != row)
    return groups


def build_banked_code(code):
    """A code whose rows fill every bank: parity columns alternate over banks 0 and 1 and every other bank
    holds one information column of each row. Row 0 has no extra information edge, so it is one lighter."""
    rng = random.Random(code.seed)
    field = galois.GF(code.q)
    m = code.m
    stride = stride_of(m)
    fours = m % 3
    sizes = [4] * fours + [3] * ((m - 4 * fours) // 3)

    def far(a, b):
        distance = (a - b) * stride % m
        return min(distance, m - distance) >= 0.1 * m

    for _ in range(PLACE_ATTEMPTS):
        linked = [set() for _ in range(m)]
        for row in range(1, m):
            linked[row].add(row - 1)
            linked[row - 1].add(row)
        groups = []
        for bank in range(2, code.row_weight):
            for _ in range(PLACE_ATTEMPTS):
                placed = group_rows(range(m), sizes, linked, far, rng)
                if placed is not None:
                    break
            if placed is None:
                break
            groups += [(bank, rows) for rows in placed]
        else:
            break
    else:
        raise RuntimeError("no 4-cycle-free banked placement found")
    if len(groups) != code.k:
        raise RuntimeError(f"{len(groups)} information columns, the code names {code.k}")

    natural = [[] for _ in range(m)]
    for col, (_, rows) in enumerate(groups):
        for row in rows:
            natural[row].append(col)
    for row in range(m):
        natural[row] += [code.k + row - 1, code.k + row] if row else [code.k]
        natural[row].sort()
    col_bank = [bank for bank, _ in groups] + [row % 2 for row in range(m)]

    h = [[rng.randrange(1, code.q) for _ in cols] for cols in natural]
    hinv = [[int(field(x) ** -1) for x in coeffs] for coeffs in h]
    return natural, h, hinv, col_bank


def addresses(col_bank, banks):
    next_addr = [0] * banks
    columns = []
    for bank in col_bank:
        columns.append((bank, next_addr[bank]))
        next_addr[bank] += 1
    return columns


def assign_banks(natural, n, build, rng):
    peers = [set() for _ in range(n)]
    for cols in natural:
        for col in cols:
            peers[col].update(c for c in cols if c != col)

    # Saturation-first colouring with a capacity per bank
    for _ in range(BANK_ATTEMPTS):
        bank = [None] * n
        load = [0] * build.banks
        tie = [rng.random() for _ in range(n)]
        for _ in range(n):
            col = max(
                (c for c in range(n) if bank[c] is None),
                key=lambda c: (len({bank[p] for p in peers[c]} - {None}), len(peers[c]), tie[c]),
            )
            used = {bank[p] for p in peers[col]}
            allowed = [b for b in range(build.banks) if b not in used and load[b] < build.depth]
            if not allowed:
                break
            bank[col] = min(allowed, key=lambda b: (load[b], b))
            load[bank[col]] += 1
        else:
            next_addr = [0] * build.banks
            columns = []
            for col in range(n):
                columns.append((bank[col], next_addr[bank[col]]))
                next_addr[bank[col]] += 1
            return columns
    raise RuntimeError("no bank assignment found")


def search_score(natural, order, build, l_row, t_row):
    plan = planner.plan_rows([natural[r] for r in order], build.pipes, 0, SEARCH_ITERATIONS, l_row, t_row)
    return 10 * max(plan.cost) + sum(plan.cost) + sum(map(sum, plan.stall))


def order_rows(natural, build, l_row, t_row, rng):
    m = len(natural)

    # Stride start: staircase neighbours land about 0.4 M apart
    stride = stride_of(m)
    order = [0] * m
    for row in range(m):
        order[row * stride % m] = row

    current = search_score(natural, order, build, l_row, t_row)
    best = (current, list(order))
    for step in range(SEARCH_STEPS):
        temperature = 30.0 * (0.2 / 30.0) ** (step / SEARCH_STEPS)
        i, j = rng.randrange(m), rng.randrange(m)
        order[i], order[j] = order[j], order[i]
        score = search_score(natural, order, build, l_row, t_row)
        if score <= current or rng.random() < math.exp((current - score) / temperature):
            current = score
            if score < best[0]:
                best = (score, list(order))
        else:
            order[i], order[j] = order[j], order[i]
    return best[1]


def make_table(name, code_name, build_name, natural, h, hinv, col_bank=None):
    code = CODES[code_name]
    build = codes.BUILDS[build_name]
    rng = random.Random(name)
    dc_max = max(len(cols) for cols in natural)
    dv_max = max(sum(col in cols for cols in natural) for col in range(code.n))
    t_row, l_row = params.T_ROW[code.q], params.l_row(code.q, dc_max)

    if col_bank is None:
        columns = assign_banks(natural, code.n, build, rng)
    else:
        columns = addresses(col_bank, build.banks)
    if name in IN_ORDER:
        order = list(range(code.m))
    else:
        order = order_rows(natural, build, l_row, t_row, rng)

    return {
        "generated_by": GENERATED_BY,
        "name": name,
        "build": build_name,
        "q": code.q,
        "n": code.n,
        "k": code.k,
        "m": code.m,
        "p": code.p,
        "dmax": code.dmax,
        "offset": code.offset,
        "scale": code.scale,
        "dc_max": dc_max,
        "dv_max": dv_max,
        "columns": [list(c) for c in columns],
        "rows": [{"row": r, "cols": natural[r], "h": h[r], "hinv": hinv[r]} for r in order],
    }


def staircase_encode(table, info, field):
    natural = sorted(table.rows, key=lambda row: row.row)
    word = np.zeros(table.n, dtype=int)
    word[: table.k] = info
    for row in natural:
        r = row.row
        acc = field(0)
        for col, h in zip(row.cols, row.h):
            if col < table.k or col == table.k + r - 1:
                acc += field(h) * field(int(word[col]))
        f = field(row.h[row.cols.index(table.k + r)])
        word[table.k + r] = int(acc / f)
    return field(word)


def check_table(table):
    field = galois.GF(table.q)
    build = codes.BUILDS[table.build]
    errors = []

    # Structure
    if sorted(row.row for row in table.rows) != list(range(table.m)):
        errors.append("host order is not a permutation of the rows")
    H = field.Zeros((table.m, table.n))
    for row in table.rows:
        for col, h, hinv in zip(row.cols, row.h, row.hinv):
            H[row.row, col] = h
            if field(h) * field(hinv) != 1:
                errors.append(f"row {row.row} column {col}: h * hinv != 1")
        staircase = {table.k + row.row} | ({table.k + row.row - 1} if row.row else set())
        if not staircase <= set(row.cols) or len(row.cols) != len(set(row.cols)):
            errors.append(f"row {row.row} breaks the staircase")
        if not 3 <= len(row.cols) <= build.dc_max:
            errors.append(f"row {row.row} has weight {len(row.cols)}")
    weights = (H != 0).sum(axis=0)
    if weights.max() != table.dv_max or max(map(len, (row.cols for row in table.rows))) != table.dc_max:
        errors.append("dc_max or dv_max disagrees with the rows")
    if table.dv_max > build.dv_max or table.q not in build.fields or weights.min() < 1:
        errors.append("column weight or field outside the build")

    # Banks
    if len(set(table.columns)) != table.n:
        errors.append("two columns share a bank address")
    if any(not (0 <= b < build.banks and 0 <= a < build.depth) for b, a in table.columns):
        errors.append("bank or address out of range")
    for row in table.rows:
        if len({table.columns[c][0] for c in row.cols}) != len(row.cols):
            errors.append(f"row {row.row} has two columns in one bank")

    # Parity part rank, encoding against a field solve
    H_info, H_parity = H[:, : table.k], H[:, table.k :]
    if np.linalg.matrix_rank(H_parity) != table.m:
        errors.append("parity part is not full rank")
    rng = np.random.default_rng(table.n)
    for _ in range(CHECK_WORDS):
        info = field(rng.integers(0, table.q, table.k))
        word = staircase_encode(table, info, field)
        if np.any(H @ word):
            errors.append("encoded word fails H v^T = 0")
            break
        solved = np.linalg.solve(H_parity, -(H_info @ info))
        if not np.array_equal(solved, word[table.k :]):
            errors.append("staircase parity disagrees with the field solve")
            break
    return errors


def cost_row(table, target):
    build = codes.BUILDS[table.build]
    t_row, l_row = params.T_ROW[table.q], params.l_row(table.q, table.dc_max)
    plan = planner.plan(table, build.pipes, 0, CHECK_ITERATIONS, l_row, t_row)
    bound = -(-table.m // build.pipes) * t_row
    return {
        "table": table.name,
        "build": table.build,
        "P": build.pipes,
        "T_row": t_row,
        "L_row": l_row,
        "issue bound": bound,
        "first": plan.cost[0],
        "steady": max(plan.cost[1:]),
        "target": target if target is not None else "-",
    }


def format_json(data):
    lines = ["{"]
    for key, value in data.items():
        if key == "columns":
            chunks = [json.dumps(value[i : i + 12])[1:-1] for i in range(0, len(value), 12)]
            lines.append(f' "columns": [\n  ' + ",\n  ".join(chunks) + "\n ],")
        elif key == "rows":
            rows = ",\n  ".join(json.dumps(row) for row in value)
            lines.append(f' "rows": [\n  {rows}\n ]')
        else:
            lines.append(f" {json.dumps(key)}: {json.dumps(value)},")
    return "\n".join(lines) + "\n}\n"


def format_hex(table, name):
    header = f"// Generated by {GENERATED_BY} from {name}.json; do not edit"
    return "\n".join([header] + [f"{word:08x}" for word in codes.table_image(table)]) + "\n"


def generate():
    outputs = {}
    for code_name, code in CODES.items():
        if code.banked:
            natural, h, hinv, col_bank = build_banked_code(code)
        else:
            (natural, h, hinv), col_bank = build_code(code), None
        for name, table_code, build, _ in TABLES:
            if table_code != code_name:
                continue
            data = make_table(name, code_name, build, natural, h, hinv, col_bank)
            table = codes.table_from_dict(data)
            errors = check_table(table)
            if errors:
                raise RuntimeError(f"{name}: " + "; ".join(errors))
            outputs[f"{name}.json"] = format_json(data)
            outputs[f"{name}.hex"] = format_hex(table, name)
    return outputs


def report():
    rows = [cost_row(codes.load_table(HERE / f"{name}.json"), target) for name, _, _, target in TABLES]
    keys = list(rows[0])
    widths = [max(len(key), *(len(str(row[key])) for row in rows)) for key in keys]
    print("  ".join(key.ljust(w) for key, w in zip(keys, widths)).rstrip())
    for row in rows:
        print("  ".join(str(row[key]).ljust(w) for key, w in zip(keys, widths)).rstrip())
    return all(row["target"] == "-" or max(row["first"], row["steady"]) <= row["target"] for row in rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--report", action="store_true", help="print the iteration costs of the committed tables")
    parser.add_argument("--check", action="store_true", help="regenerate and compare with the committed tables")
    args = parser.parse_args()

    if args.report:
        return 0 if report() else 1

    outputs = generate()
    if args.check:
        stale = [name for name, text in outputs.items()
                 if not (HERE / name).exists() or (HERE / name).read_text() != text]
        for name in stale:
            print(f"{name} differs from the generator's output")
        return 1 if stale else 0

    for name, text in outputs.items():
        (HERE / name).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
