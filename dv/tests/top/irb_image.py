# Code table images: reading the committed hex files and checking them as the loader must
from dataclasses import dataclass
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
CODES = ROOT / "dv" / "codes"

MAGIC = 0x31425249
HEADER_WORDS = 8


@dataclass(frozen=True)
class Limits:
    gf256: bool
    n_max: int
    m_max: int
    dc_max: int
    dv_max: int
    banks: int
    depth: int

    @property
    def capacity(self):
        return HEADER_WORDS + self.n_max + self.m_max + self.m_max * self.dc_max


# Values of the BUILD, SIZES and LIMITS registers
LIMITS = {
    "small": Limits(False, 192, 96, 6, 4, 6, 32),
    "large": Limits(True, 384, 192, 8, 4, 8, 48),
}

# Fields as the microarchitecture specification fixes them, built here apart from the model
POLYS = {64: "x^6 + x^4 + x^3 + x + 1", 256: "x^8 + x^4 + x^3 + x^2 + 1"}


class _Fields(dict):
    """Builds a field on its first use, because galois takes seconds to build one and most tests need none."""

    def __missing__(self, q):
        import galois

        field = galois.GF(q, irreducible_poly=POLYS[q])
        self[q] = field
        return field


FIELDS = _Fields()


def _poly_mask(text):
    mask = 0
    for term in text.split("+"):
        term = term.strip()
        mask |= 1 << (int(term.split("^")[1]) if "^" in term else int(term == "x"))
    return mask


def _is_inverse_table(q, table):
    """A permutation of the nonzero symbols that is its own inverse, as every field's inversion is."""
    return (isinstance(table, list) and len(table) == q and table[0] == 0
            and sorted(table[1:]) == list(range(1, q)) and all(table[table[a]] == a for a in range(1, q)))


class _Inverses(dict):
    """Inverse tables of the fields above, for the loader's h x h^-1 rule.

    Every test loads its codes, so every test process would otherwise build both fields. The table is
    built once with galois and kept in the build folder, named by the polynomial and the galois version.
    A file that is truncated or altered is built again.
    """

    def __missing__(self, q):
        from irbmodel.gf import cached_table

        def build():
            field = FIELDS[q]
            return [0] + [int(np.reciprocal(field(a))) for a in range(1, q)]

        table = cached_table(f"bench_inv{q}_{_poly_mask(POLYS[q]):x}", build, lambda table: _is_inverse_table(q, table))
        self[q] = table
        return table


INVERSES = _Inverses()

VAL_BITS = {64: 9, 256: 10}


def read_hex(name):
    words = []
    for line in (CODES / f"{name}.hex").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            words.append(int(line, 16))
    return words


def image_bytes(words):
    return b"".join(word.to_bytes(4, "little") for word in words)


def header(words):
    return {
        "field": words[1] & 1,
        "p": (words[1] >> 8) & 0xF,
        "dmax": (words[1] >> 16) & 0xFF,
        "n": words[2] & 0xFFFF,
        "k": words[2] >> 16,
        "m": words[3] & 0xFFFF,
        "dc_max": (words[3] >> 16) & 0xF,
        "dv_max": (words[3] >> 20) & 0xF,
        "offset": words[4] & 0xFF,
        "scale": (words[4] >> 8) & 0x3F,
        "words": words[5] & 0xFFFF,
        "dmax_qam16": words[6] & 0xFF,
        "dmax_qam64": (words[6] >> 8) & 0xFF,
    }


def dmax_values(words):
    """The dmax of BPSK, 16-QAM and 64-QAM, where a zero in word 6 stands for BPSK's."""
    head = header(words)
    return tuple(value or head["dmax"] for value in (head["dmax"], head["dmax_qam16"], head["dmax_qam64"]))


def set_params(words, p=None, dmax=None, dmax_qam16=None, dmax_qam64=None):
    """A copy of an image with its p, dmax or word 6 replaced."""
    words = list(words)
    if p is not None:
        words[1] = (words[1] & ~0xF00) | p << 8
    if dmax is not None:
        words[1] = (words[1] & ~0xFF0000) | dmax << 16
    if dmax_qam16 is not None:
        words[6] = (words[6] & ~0xFF) | dmax_qam16
    if dmax_qam64 is not None:
        words[6] = (words[6] & ~0xFF00) | dmax_qam64 << 8
    return words


def header_error(words, src_len, lim):
    if words[0] != MAGIC:
        return 0x01
    head = header(words)
    if src_len % 16 or head["words"] != src_len // 4 or head["words"] > lim.capacity:
        return 0x02
    if head["field"] and not lim.gf256:
        return 0x03
    n, m = head["n"], head["m"]
    if not 2 <= n <= lim.n_max:
        return 0x04
    if m == 0 or m > lim.m_max or 2 * m > n:
        return 0x05
    if head["k"] != n - m:
        return 0x06
    if not 3 <= head["dc_max"] <= lim.dc_max:
        return 0x07
    if not 1 <= head["dv_max"] <= lim.dv_max:
        return 0x08
    q = 256 if head["field"] else 64
    p = head["p"]
    if (not 1 <= p <= VAL_BITS[q] or any(not 1 <= dmax <= 145 or 2**p - 1 >= 32 * dmax for dmax in dmax_values(words))
            or head["scale"] > 32):
        return 0x09
    return None


def row_errors(words, lim):
    """Every body rule the image breaks; the loader may report any one of them."""
    head = header(words)
    n, k, m = head["n"], head["k"], head["m"]
    q = 256 if head["field"] else 64
    inverse = INVERSES[q]
    errors = set()

    columns = [(w & 0xFF, (w >> 8) & 0xFF) for w in words[HEADER_WORDS:HEADER_WORDS + n]]
    if any(bank >= lim.banks for bank, _ in columns):
        errors.add(0x13)
    if any(addr >= lim.depth for _, addr in columns):
        errors.add(0x14)
    if len(set(columns)) != n:
        errors.add(0x15)

    at = HEADER_WORDS + n
    natural = []
    weight = [0] * n
    edges = 0
    for _ in range(m):
        if at >= len(words):
            errors.add(0x1A)
            return errors
        row, dc = words[at] & 0xFFFF, (words[at] >> 16) & 0xF
        edge_words = words[at + 1:at + 1 + dc]
        at += 1 + dc
        edges += dc
        natural.append(row)
        if not 3 <= dc <= head["dc_max"]:
            errors.add(0x10)
        cols = [w & 0xFFFF for w in edge_words]
        if any(c >= n for c in cols) or len(set(cols)) != len(cols):
            errors.add(0x11)
        banks = [columns[c][0] for c in cols if c < n]
        if len(set(banks)) != len(banks):
            errors.add(0x16)
        for c in cols:
            if c < n:
                weight[c] += 1
        expected = {k + row} | ({k + row - 1} if row >= 1 else set())
        if not expected <= set(cols) or any(c >= k and c not in expected for c in cols):
            errors.add(0x18)
        for w in edge_words:
            h, hinv = (w >> 16) & 0xFF, w >> 24
            if h == 0 or h >= q or hinv >= q or hinv != inverse[h]:
                errors.add(0x19)
    if max(weight) > head["dv_max"]:
        errors.add(0x12)
    if sorted(natural) != list(range(m)):
        errors.add(0x17)
    if head["words"] != -(-(HEADER_WORDS + n + m + edges) // 4) * 4:
        errors.add(0x1A)
    return errors


def expected_result(words, src_len, build):
    """(None, set()) for an image the build takes, (sub-code, None) for a header fault,
    or (None, set of sub-codes) for faults in the body."""
    lim = LIMITS[build]
    code = header_error(words, src_len, lim)
    if code is not None:
        return code, None
    return None, row_errors(words, lim)


def accepted(words, build):
    code, errors = expected_result(words, 4 * len(words), build)
    return code is None and not errors


def parity_matrix(words):
    """H over the image's field, rows by natural index."""
    head = header(words)
    q = 256 if head["field"] else 64
    field = FIELDS[q]
    n, m = head["n"], head["m"]
    matrix = field.Zeros((m, n))
    at = HEADER_WORDS + n
    for _ in range(m):
        row, dc = words[at] & 0xFFFF, (words[at] >> 16) & 0xF
        for w in words[at + 1:at + 1 + dc]:
            matrix[row, w & 0xFFFF] = (w >> 16) & 0xFF
        at += 1 + dc
    return matrix
