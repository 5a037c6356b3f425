"""Error counters, error log records and interrupt status read by their register names."""

from model.config import LINE_SHIFT

COUNTERS = ("DATA_CORR", "DATA_UNCORR", "TAG_CORR", "TAG_UNCORR", "MEM_READ", "MEM_WRITE")
RECORD_FIELDS = ("KIND", "SLICE", "WAY", "GRANULE", "SCRUB", "RESP", "SET")
LOG_DEPTH = 8
NO_EVENTS = dict.fromkeys(COUNTERS, 0)


async def counters(regs):
    return {name: await regs.read(f"ERR_CNT_{name}") for name in COUNTERS}


def counted(before, after):
    """Events of each counter between two reads of all six."""
    return {name: after[name] - before[name] for name in COUNTERS}


async def pop_records(regs):
    """Every record of the log, oldest first, popped as software does it."""
    status = await regs.read("ERR_LOG_STATUS")
    held = regs.field("ERR_LOG_STATUS", "COUNT", status)
    records = []
    for _ in range(LOG_DEPTH + 1):
        info = await regs.read("ERR_LOG_INFO")
        if not regs.field("ERR_LOG_INFO", "VALID", info):
            break
        low = await regs.read("ERR_LOG_ADDR_LO")
        high = await regs.read("ERR_LOG_ADDR_HI")
        record = {name: regs.field("ERR_LOG_INFO", name, info) for name in RECORD_FIELDS}
        record["ADDR"] = ((regs.field("ERR_LOG_ADDR_HI", "ADDR", high) << (32 - LINE_SHIFT))
                          | regs.field("ERR_LOG_ADDR_LO", "ADDR", low)) << LINE_SHIFT
        records.append(record)
        await regs.write_fields("ERR_CTRL", pop=1)
    if len(records) != held:
        raise AssertionError(f"ERR_LOG_STATUS.COUNT read {held}, but {len(records)} records were popped")
    return records


def kind(regs, name):
    return regs.defs[f"KN_ERR_KIND_{name}"]


def expected_record(regs, kind_name, slice_index, set_index, way=0, granule=0, scrub=0, resp=0,
                    addr=0):
    """A record as *Knighton-LLC interface*, section "Error counters and error log", gives it."""
    return {"KIND": kind(regs, kind_name), "SLICE": slice_index, "WAY": way, "GRANULE": granule,
            "SCRUB": scrub, "RESP": int(resp), "SET": set_index, "ADDR": addr}


def line_record(cfg, regs, kind_name, addr, **fields):
    """The record of an event on the line at `addr`, with its line address for data and memory kinds."""
    line_addr = 0 if kind_name.startswith("TAG") else addr & ~((1 << LINE_SHIFT) - 1)
    return expected_record(regs, kind_name, cfg.slice_of(addr), cfg.set_of(addr), addr=line_addr,
                           **fields)


def by_address(record):
    return record["ADDR"], record["KIND"]


def show(record):
    return ", ".join(f"{name} {value:#x}" if name == "ADDR" else f"{name} {value}"
                     for name, value in record.items())


def check_records(records, expected, what):
    """The records equal the expected ones in order."""
    if records != expected:
        found = "; ".join(show(r) for r in records) or "none"
        wanted = "; ".join(show(r) for r in expected) or "none"
        raise AssertionError(f"{what}: error log held [{found}], expected [{wanted}]")


async def irq_status(regs, *names):
    """The named IRQ_STATUS bits as a dict of booleans."""
    value = await regs.read("IRQ_STATUS")
    return {name: bool(value & regs.defs[f"KN_IRQ_STATUS_{name}_MASK"]) for name in names}


async def clear_irq(regs):
    await regs.write("IRQ_STATUS", 0x3F)


async def check_pending_repair(tb, addr, before, lookups, way=0):
    """A double-bit tag error in the pending way of `addr`, found and repaired by its lookups.

    Each lookup that finds the error before the repair reports one TAG_UNCORR
    event with a tag record (address 0), so between one and `lookups` of them,
    and nothing else is counted (*Knighton-LLC interface*, section "ECC at the
    ports").
    """
    regs = tb.regs
    events = counted(before, await counters(regs))
    found = events["TAG_UNCORR"]
    assert 1 <= found <= lookups, (
        f"{found} uncorrectable tag events for a pending way that {lookups} lookups could find")
    assert events == dict(NO_EVENTS, TAG_UNCORR=found), f"error events {events}"
    tb.checks.setdefault("pending_tag_events", []).append(found)
    record = expected_record(regs, "TAG_UNCORR", tb.cfg.slice_of(addr), tb.cfg.set_of(addr), way=way)
    check_records(await pop_records(regs), [record] * found, f"pending way of line {addr:#x}")
    assert (await irq_status(regs, "UNCORR"))["UNCORR"], "IRQ_STATUS.UNCORR not set"
    await clear_irq(regs)
