"""Packed records as the RTL lays them out, most significant field first."""

SLICE_CFG = [("scrub_en", 1), ("scrub_interval", 16), ("maint_share", 5), ("way_power", 16)]
MAINT_CMD = [("op", 2), ("scope", 2), ("part", 6), ("base", 42), ("lines", 42)]


def unpack(value, layout):
    fields = {}
    pos = sum(w for _, w in layout)
    for name, width in layout:
        pos -= width
        fields[name] = (value >> pos) & ((1 << width) - 1)
    return fields


def pack(fields, layout):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value
