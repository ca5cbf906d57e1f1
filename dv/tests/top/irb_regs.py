# Register, descriptor and record fields read from sw/irb_regs.h
import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "irb_regs.h"

_DEFINE = re.compile(r"^#define\s+IRB_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$")


def _read_header():
    values = {}
    for line in HEADER.read_text().splitlines():
        match = _DEFINE.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    if "REG_ID" not in values or "CPL_SYND_WEIGHT_MASK" not in values:
        raise RuntimeError(f"{HEADER.name} did not parse")
    return values


DEFS = _read_header()


def const(name):
    return DEFS[name]


def reg(name):
    return DEFS[f"REG_{name}"]


def get(field, word):
    return (word & DEFS[f"{field}_MASK"]) >> DEFS[f"{field}_SHIFT"]


def prep(field, value):
    mask = DEFS[f"{field}_MASK"]
    shifted = value << DEFS[f"{field}_SHIFT"]
    if shifted & ~mask:
        raise ValueError(f"{value} does not fit {field}")
    return shifted


ERROR_NAMES = {value: name[len("ERROR_"):] for name, value in DEFS.items() if name.startswith("ERROR_")}
