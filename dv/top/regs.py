"""Register access by the names of the software header."""

import re
from pathlib import Path

from . import coverage

HEADER = Path(__file__).resolve().parents[2] / "sw" / "kn_llc_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+(KN_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*(?:/\*.*\*/)?\s*$")
_MACRO = re.compile(r"^\s*#define\s+KN_\w+\(")


def parse_header(path=HEADER):
    """Every numeric #define of the header; any other #define line is an error."""
    values = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.lstrip().startswith("#define"):
            continue
        match = _DEFINE.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
        elif _MACRO.match(line) or line.split()[1].endswith("_H"):
            continue
        else:
            raise ValueError(f"{path}:{number}: cannot parse {line.strip()!r}")
    return values


class Regs:
    """Named register reads and writes through a cocotbext-apb master."""

    def __init__(self, apb, header=HEADER, on_maintenance=None):
        self.apb = apb
        self.defs = parse_header(header)
        self.on_maintenance = on_maintenance
        self.reset()

    def reset(self):
        """The block was reset: forget the shadow of WAY_POWER."""
        self.way_power = self.defs["KN_WAY_POWER_MASK_MASK"]

    def offset(self, name, index=None):
        base = self.defs[f"KN_{name}_OFFSET"]
        if index is not None:
            base += index * self.defs["KN_PART_STRIDE"]
        return base

    def field(self, reg, name, value):
        mask = self.defs[f"KN_{reg}_{name}_MASK"]
        return (value & mask) >> self.defs[f"KN_{reg}_{name}_SHIFT"]

    def make(self, reg, **fields):
        word = 0
        for name, value in fields.items():
            shift = self.defs[f"KN_{reg}_{name.upper()}_SHIFT"]
            mask = self.defs[f"KN_{reg}_{name.upper()}_MASK"]
            if (value << shift) & ~mask:
                raise ValueError(f"{reg}.{name} value {value} does not fit")
            word |= value << shift
        return word

    async def read(self, name, index=None, error_expected=False):
        data = await self.apb.read(self.offset(name, index), error_expected=error_expected)
        value = int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)
        if name == "ERR_LOG_INFO" and self.field(name, "VALID", value):
            kind = self.field(name, "KIND", value)
            if kind < len(coverage.ECC_LOG_KINDS):
                coverage.sample_error_log(kind, self.field(name, "SCRUB", value))
        return value

    async def write(self, name, value, index=None, error_expected=False):
        await self.apb.write(self.offset(name, index), value, error_expected=error_expected)
        if error_expected:
            return
        if name == "WAY_POWER":
            coverage.sample_power(self.way_power, value & self.defs["KN_WAY_POWER_MASK_MASK"])
            self.way_power = value & self.defs["KN_WAY_POWER_MASK_MASK"]
        elif name == "PART_REGULATOR" and self.field(name, "ENABLE", value):
            coverage.sample_regulator("enabled")

    async def write_fields(self, name, index=None, **fields):
        await self.write(name, self.make(name, **fields), index)

    async def read_field(self, name, field, index=None):
        return self.field(name, field.upper(), await self.read(name, index))

    # Maintenance and monitors

    async def maintenance(self, op, scope, base=0, lines=0, partition=0, timeout=2_000_000):
        await self.write("MAINT_BASE_LO", base & 0xFFFFFFC0)
        await self.write("MAINT_BASE_HI", (base >> 32) & 0xFFFF)
        await self.write("MAINT_SIZE", lines)
        if self.on_maintenance is not None:
            self.on_maintenance(op, scope)
        await self.write("MAINT_CMD", self.make(
            "MAINT_CMD", op=op, scope=scope, partition=partition, start=1))
        for _ in range(timeout):
            if not await self.read_field("STATUS", "maint_busy"):
                return
        raise TimeoutError("maintenance command did not complete")

    async def clean_all(self):
        await self.maintenance(self.defs["KN_MAINT_OP_CLEAN"], self.defs["KN_MAINT_SCOPE_ALL"])

    async def monitor(self, slice_index, partition):
        await self.write_fields("MON_SELECT", slice=slice_index, partition=partition)
        return {
            "occupancy": await self.read("MON_OCCUPANCY"),
            "stash_occupancy": await self.read("MON_STASH_OCCUPANCY"),
            "hits": await self.read("MON_HITS"),
            "misses": await self.read("MON_MISSES"),
            "mem_bytes": await self.read("MON_MEM_BYTES_LO")
            | (await self.read("MON_MEM_BYTES_HI")) << 32,
        }

    async def set_partition(self, partition, mask=None, capacity=None, stash=None):
        if mask is not None:
            await self.write("PART_WAY_MASK", mask, partition)
        if capacity is not None or stash is not None:
            old = await self.read("PART_QUOTA", partition)
            capacity = self.field("PART_QUOTA", "CAPACITY", old) if capacity is None else capacity
            stash = self.field("PART_QUOTA", "STASH", old) if stash is None else stash
            await self.write_fields("PART_QUOTA", partition, capacity=capacity, stash=stash)
