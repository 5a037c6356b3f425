"""Register offsets, shifts and masks read from the software header."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "kn_llc_regs.h"


def load(path=HEADER):
    """Every numeric #define of the header as a name to value map."""
    values = {}
    pattern = re.compile(r"^#define\s+(KN_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    for line in path.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


REGS = load()


def off(name):
    return REGS[f"KN_{name}_OFFSET"]


def mask(reg, field):
    return REGS[f"KN_{reg}_{field}_MASK"]


def shift(reg, field):
    return REGS[f"KN_{reg}_{field}_SHIFT"]


def field(reg, name, value):
    """Places a field value in its register position."""
    return (value << shift(reg, name)) & mask(reg, name)


def get_field(reg, name, word):
    return (word & mask(reg, name)) >> shift(reg, name)


def part_addr(reg, n):
    return REGS[f"KN_PART_{reg}_OFFSET"] + n * REGS["KN_PART_STRIDE"]
