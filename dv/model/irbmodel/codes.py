"""Code tables: loading the generated JSON and building the table image."""

import json
from dataclasses import dataclass, replace

from .params import MOD_BPSK, MOD_QAM16, MOD_QAM64, VAL_BITS

IMAGE_MAGIC = 0x31425249
IMAGE_HEADER_WORDS = 8


@dataclass(frozen=True)
class Build:
    pipes: int
    banks: int
    depth: int
    fields: tuple
    n_max: int
    m_max: int
    dc_max: int
    dv_max: int


# Posterior banks are DC_MAX wide, so a row of full weight uses every bank
BUILDS = {
    "small": Build(pipes=2, banks=6, depth=32, fields=(64,), n_max=192, m_max=96, dc_max=6, dv_max=4),
    "large": Build(pipes=4, banks=8, depth=48, fields=(64, 256), n_max=384, m_max=192, dc_max=8, dv_max=4),
}


@dataclass(frozen=True)
class Row:
    row: int
    cols: tuple
    h: tuple
    hinv: tuple


@dataclass(frozen=True)
class Table:
    name: str
    build: str
    q: int
    n: int
    k: int
    m: int
    p: int
    dmax: int
    offset: int
    scale: int
    dc_max: int
    dv_max: int
    columns: tuple
    rows: tuple
    # Word 6 of the image, 0 for BPSK's dmax
    dmax16: int = 0
    dmax64: int = 0


def table_from_dict(data):
    rows = tuple(
        Row(row["row"], tuple(row["cols"]), tuple(row["h"]), tuple(row["hinv"]))
        for row in data["rows"]
    )
    columns = tuple((bank, addr) for bank, addr in data["columns"])
    fields = ("name", "build", "q", "n", "k", "m", "p", "dmax", "offset", "scale", "dc_max", "dv_max")
    return Table(**{key: data[key] for key in fields}, columns=columns, rows=rows,
                 dmax16=data.get("dmax16", 0), dmax64=data.get("dmax64", 0))


def with_qam_dmax(table, dmax16, dmax64):
    return replace(table, dmax16=dmax16, dmax64=dmax64)


def mod_dmax(table, mod):
    """dmax_b, the dmax that the channel lists of modulation mod use."""
    own = {MOD_BPSK: 0, MOD_QAM16: getattr(table, "dmax16", 0), MOD_QAM64: getattr(table, "dmax64", 0)}[mod]
    return own or table.dmax


def params_ok(q, p, dmax):
    """The loader's PARAMS rule for p and one dmax (s is checked apart)."""
    return 1 <= p <= VAL_BITS[q] and 1 <= dmax <= 145 and (1 << p) - 1 < 32 * dmax


def table_params_ok(table):
    dmaxes = [table.dmax] + [value for value in (table.dmax16, table.dmax64) if value]
    return all(params_ok(table.q, table.p, dmax) for dmax in dmaxes) and table.scale <= 32


def load_table(path):
    with open(path) as handle:
        return table_from_dict(json.load(handle))


def table_image(table):
    field = 1 if table.q == 256 else 0
    words = [
        IMAGE_MAGIC,
        field | table.p << 8 | table.dmax << 16,
        table.n | table.k << 16,
        table.m | table.dc_max << 16 | table.dv_max << 20,
        table.offset | table.scale << 8,
        0,
        table.dmax16 | table.dmax64 << 8,
        0,
    ]

    for bank, addr in table.columns:
        words.append(bank | addr << 8)

    for row in table.rows:
        words.append(row.row | len(row.cols) << 16)
        for col, h, hinv in zip(row.cols, row.h, row.hinv):
            words.append(col | h << 16 | hinv << 24)

    words += [0] * (-len(words) % 4)

    # Word 5 counts the whole image, padding included
    words[5] = len(words)
    return words
