"""Cover points of the top-level test plan, sampled from the ports, the memories and the registers."""

import json
import os

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model import AtomicOp, Burst, Hint, Resp, User, split_lines
from model.axi import Request, expand, port_error
from model.config import LINE_SHIFT

LENGTHS = [0, 1, 2, 3, "long"]
SIZES = list(range(7))
BURSTS = ["FIXED", "INCR", "WRAP"]
FULL_STROBES = (1 << 64) - 1

# The port and slice bins follow the build under test, so a layout run is not
# charged for ports and slices it does not have
_SIZE = json.loads(os.environ.get("KN_TB_CONFIG", "{}"))
PORTS = list(range(_SIZE.get("NUM_PORTS", 10)))
SLICES = list(range(_SIZE.get("NUM_SLICES", 16)))

READ_KINDS = ["hit", "miss", "secondary", "behind_memory_write", "fill_error", "answered_at_port"]
WRITE_KINDS = ["full_line_no_read", "partial_no_read", "fetch_merge", "joined_miss",
               "write_around", "fill_error", "answered_at_port"]
REPLAY_CONDITIONS = ["mshr_table_full", "secondary_list_full", "fill_merge_closing",
                     "write_behind_no_allocate_read", "write_back_buffer_full",
                     "write_tracking_full", "response_fifo_pressure", "line_rmw_in_flight",
                     "victim_row_rmw_locked", "tracked_memory_write"]
HAZARDS = ["1_same_line_misses", "3_partial_write_then_evicting_miss",
           "4_exclusive_writes_two_ports", "5_read_of_line_during_write_back",
           "6_regulated_misses_beside_hits", "7_read_in_write_around_window",
           "8_fill_error_many_requesters", "9_partial_write_miss_fill_error",
           "10_clean_with_memory_writes_outstanding", "11_tag_error_pending_way",
           "14_misses_at_quota", "15_one_port_two_slices"]
ATOMIC_OPS = [op.name for op in AtomicOp if op != AtomicOp.NONE]
ATOMIC_OUTCOMES = ["okay", "cas_swapped", "cas_kept", "error_response", "malformed"]
EXCLUSIVE_OUTCOMES = ["read_exokay", "read_across_lines", "read_error", "write_exokay",
                      "write_failed", "write_across_lines"]
STASH_OUTCOMES = ["full_line_no_read", "partial_fetch_merge", "partial_hit", "written_around",
                  "ignored_on_core_port", "no_allocate"]
ECC_EVENTS = ["data_single_read", "data_single_scrub", "data_double_read",
              "data_double_partial_write", "data_double_atomic", "data_double_healed",
              "data_double_evicted", "tag_single_lookup", "tag_double_other_way",
              "tag_double_pending_way"]
ECC_LOG_KINDS = ["data_corr", "data_uncorr", "tag_corr", "tag_uncorr", "mem_read", "mem_write"]
MEMORY_RESPS = ["OKAY", "SLVERR", "DECERR"]
MAINT_OPS = ["clean", "invalidate", "clean_invalidate"]
MAINT_SCOPES = ["range", "partition", "all"]
POWER_CHANGES = ["down", "up", "down_and_up", "unchanged"]
REGULATOR = ["enabled", "throttled"]
WRITE_BACK_ENTRIES = 32


def _length(req):
    return req["length"] if req["length"] <= 3 else "long"


def _request(req):
    return Request(req["addr"], req["length"], req["size"], req["burst"], req["lock"], req["user"])


def _pieces(req):
    if port_error(_request(req), req["write"]):
        return 0
    return len(split_lines(expand(req["addr"], req["length"], req["size"], req["burst"])))


def _revisits(req):
    if port_error(_request(req), req["write"]):
        return False
    pieces = split_lines(expand(req["addr"], req["length"], req["size"], req["burst"]))
    return len({piece.line for piece in pieces}) < len(pieces)


def burst_slices(req, slice_of):
    if port_error(_request(req), req["write"]):
        return 0
    beats = expand(req["addr"], req["length"], req["size"], req["burst"])
    return len({slice_of(beat.line << LINE_SHIFT) for beat in beats})


def _cover_point(name, bins, xf=lambda value: value):
    """The sampling function of a cover point over one value."""
    @CoverPoint(name, xf=xf, bins=bins)
    def _sample(value):
        pass
    return _sample


def _resp_name(resp):
    return Resp(resp).name


def _strobe_kind(strb):
    return "full" if strb == FULL_STROBES else ("none" if strb == 0 else "partial")


# Requests at the ports


@CoverPoint("top.request.kind", xf=lambda req: "write" if req["write"] else "read",
            bins=["read", "write"])
@CoverPoint("top.request.length", xf=_length, bins=LENGTHS)
@CoverPoint("top.request.size", xf=lambda req: req["size"], bins=SIZES)
@CoverPoint("top.request.burst", bins=BURSTS,
            xf=lambda req: Burst(req["burst"]).name if req["burst"] < 3 else "RESERVED")
@CoverPoint("top.request.unaligned", xf=lambda req: bool(req["addr"] % (1 << req["size"])),
            bins=[False, True])
@CoverPoint("top.request.line_requests", xf=_pieces, bins=[0, 1, 2, 3, 4])
@CoverPoint("top.request.wrap_revisits_line", xf=_revisits, bins=[False, True])
@CoverPoint("top.request.slices", xf=lambda req: req["slices"], bins=[0, 1, 2])
@CoverPoint("top.request.port", xf=lambda req: req["port"], bins=PORTS)
@CoverPoint("top.request.slice", xf=lambda req: req["slice"], bins=SLICES)
@CoverPoint("top.request.hint", xf=lambda req: User.decode(req["user"]).hint, bins=[0, 1, 2, 3])
@CoverPoint("top.request.exclusive", xf=lambda req: bool(req["lock"]), bins=[False, True])
@CoverPoint("top.request.stash", xf=lambda req: req["write"] and User.decode(req["user"]).stash,
            bins=[False, True])
@CoverPoint("top.request.atomic", xf=lambda req: User.decode(req["user"]).atomic if req["write"] else 0,
            bins=list(range(16)))
@CoverCross("top.request.shape", items=["top.request.burst", "top.request.length", "top.request.size"])
def sample_request(req):
    pass


sample_read_resp = _cover_point("top.read.resp", [r.name for r in Resp], _resp_name)
sample_write_resp = _cover_point("top.write.resp", [r.name for r in Resp], _resp_name)
sample_memory_read = _cover_point("top.memory.read_resp", MEMORY_RESPS, _resp_name)
sample_memory_write = _cover_point("top.memory.write_resp", MEMORY_RESPS, _resp_name)
sample_memory_strobes = _cover_point("top.memory.strobes", ["full", "partial", "none"], _strobe_kind)
sample_same_id_depth = _cover_point("top.id.outstanding", list(range(1, 9)), lambda depth: min(depth, 8))


# Line requests, replays and hazards, inferred from port and memory traffic

sample_read_kind = _cover_point("top.line.read_kind", READ_KINDS)
sample_write_kind = _cover_point("top.line.write_kind", WRITE_KINDS)
sample_replay = _cover_point("top.replay.condition", REPLAY_CONDITIONS)
sample_hazard = _cover_point("top.hazard.review_case", HAZARDS)


# Features


@CoverPoint("top.atomic.op", xf=lambda op, size, outcome: AtomicOp(op).name, bins=ATOMIC_OPS)
@CoverPoint("top.atomic.operand_bits", xf=lambda op, size, outcome: size, bins=[32, 64])
@CoverPoint("top.atomic.outcome", xf=lambda op, size, outcome: outcome, bins=ATOMIC_OUTCOMES)
@CoverCross("top.atomic.op_by_size", items=["top.atomic.op", "top.atomic.operand_bits"])
def sample_atomic(op, size, outcome):
    pass


sample_atomic_malformed = _cover_point("top.atomic.malformed",
                                       ["opcode", "length", "burst", "size", "alignment", "lock"])
sample_exclusive = _cover_point("top.exclusive.outcome", EXCLUSIVE_OUTCOMES)
sample_stash = _cover_point("top.stash.outcome", STASH_OUTCOMES)
sample_ecc = _cover_point("top.ecc.event", ECC_EVENTS)


@CoverPoint("top.ecc.log_kind", xf=lambda kind, scrub: ECC_LOG_KINDS[kind], bins=ECC_LOG_KINDS)
@CoverPoint("top.ecc.log_scrub", xf=lambda kind, scrub: bool(scrub), bins=[False, True])
def sample_error_log(kind, scrub):
    pass


@CoverPoint("top.maint.op", xf=lambda op, scope, busy: MAINT_OPS[op - 1], bins=MAINT_OPS)
@CoverPoint("top.maint.scope", xf=lambda op, scope, busy: MAINT_SCOPES[scope], bins=MAINT_SCOPES)
@CoverPoint("top.maint.under_traffic", xf=lambda op, scope, busy: busy, bins=[False, True])
@CoverCross("top.maint.command", items=["top.maint.op", "top.maint.scope"])
def sample_maintenance(op, scope, busy):
    pass


@CoverPoint("top.power.change", xf=lambda old, new: _power_change(old, new), bins=POWER_CHANGES)
def sample_power(old, new):
    pass


def _power_change(old, new):
    down = old & ~new
    up = new & ~old
    if down and up:
        return "down_and_up"
    if down:
        return "down"
    return "up" if up else "unchanged"


sample_regulator = _cover_point("top.regulator", REGULATOR)


class Observer:
    """Infers the line-level cover points from handshakes at the ports and the memories.

    A line request is classified by the memory traffic of its line between
    its request and its response: a memory read started inside that window
    makes a miss, one already outstanding makes a secondary, and an
    outstanding memory write means the request waited behind it.
    """

    RMW_WINDOW = 8
    SAME_LINE_WINDOW = 5

    def __init__(self, cfg):
        self.cfg = cfg
        self.mem_read = {}          # line -> (cycle of memory AR, first requester kind)
        self.mem_read_done = {}     # line -> cycle of memory R
        self.mem_write = {}         # line -> cycle of memory AW
        self.mem_write_wait = {}    # slice -> lines whose memory W is not accepted yet
        self.mem_write_lines = {}   # slice -> memory AW lines in order, waiting for W
        self.mem_write_strobes = {}  # slice -> memory W strobes in order, waiting for AW
        self.joined = {}            # line -> requests that arrived during its memory read
        self.last_ar = {}           # line -> cycle of the last memory AR
        self.partial_writes = {}    # line -> cycle of a partial write without memory read
        self.set_partial = {}       # (slice, set) -> cycle of a partial write
        self.excl_writes = {}       # line -> (port, cycle) of the last exclusive write
        self.write_windows = {}     # line -> list of [mask, start, end] of writes
        self.pieces = {}            # id(txn) -> list of line states at the request
        self.failed_fills = {}      # line -> requesters of a failing fill
        self.last_request = {}      # line -> True when the last request was a no-allocate read
        self.port_reads = {}        # port -> {id(txn): (slices, lines)}
        self.max_write_wait = {}    # slice -> most memory AWs waiting for W at once
        self.buffer_holds = {}      # slice -> [port B cycle, memory W cycle] of write-arounds

    # Requests

    def request(self, txn, write, now, r_stall=False):
        if txn.error:
            return
        no_allocate_read = not write and User.decode(txn.req.user).hint == Hint.NO_ALLOCATE
        req = txn.req
        beats = txn.beats
        states = []
        slices = set()
        for piece in split_lines(beats):
            line = piece.line
            addr = line << LINE_SHIFT
            slices.add(self.cfg.slice_of(addr))
            reading = line in self.mem_read
            states.append(dict(line=line, reading=reading, writing=line in self.mem_write))
            self.last_request[line] = no_allocate_read
            if reading:
                count = self.joined.get(line, 0) + 1
                self.joined[line] = count
                if count >= 9:
                    sample_replay("secondary_list_full")
                if now - self.mem_read[line][0] <= self.SAME_LINE_WINDOW:
                    sample_hazard("1_same_line_misses")
                if write and self.mem_read[line][1] == "no_allocate_read":
                    sample_replay("write_behind_no_allocate_read")
            done = self.mem_read_done.get(line)
            if done is not None and 0 <= now - done <= 3:
                sample_replay("fill_merge_closing")
            if line in self.mem_write:
                sample_replay("tracked_memory_write")
                if not write:
                    around = any(w[0] != FULL_STROBES for w in self.write_windows.get(line, []))
                    sample_hazard("7_read_in_write_around_window" if around
                                  else "5_read_of_line_during_write_back")
            slice_index = self.cfg.slice_of(addr)
            key = (slice_index, self.cfg.set_of(addr))
            partial = self.partial_writes.get(line)
            if partial is not None and now - partial <= self.RMW_WINDOW:
                sample_replay("line_rmw_in_flight")
            locked = self.set_partial.get(key)
            if locked is not None and locked[1] != line and now - locked[0] <= self.RMW_WINDOW:
                sample_hazard("3_partial_write_then_evicting_miss")
                sample_replay("victim_row_rmw_locked")
            if write and txn.exclusive:
                last = self.excl_writes.get(line)
                if last is not None and last[0] != txn.port and now - last[1] <= self.SAME_LINE_WINDOW:
                    sample_hazard("4_exclusive_writes_two_ports")
                self.excl_writes[line] = (txn.port, now)
        self.pieces[id(txn)] = states
        if not write:
            reads = self.port_reads.setdefault(txn.port, {})
            reads[id(txn)] = (slices, [state["line"] for state in states])
            busy = set()
            missing = False
            for other_slices, lines in reads.values():
                busy |= other_slices
                missing = missing or any(line in self.mem_read for line in lines)
            if len(busy) >= 2 and missing:
                sample_hazard("15_one_port_two_slices")
            if len(busy) >= 2 and r_stall:
                sample_replay("response_fifo_pressure")

    def write_data(self, txn, now):
        """All W beats of a write are in: note partial writes for the RMW hazards."""
        for piece in txn.pieces:
            line = piece.line
            addr = line << LINE_SHIFT
            if piece.mask != FULL_STROBES and not txn.op:
                self.partial_writes[line] = now
                key = (self.cfg.slice_of(addr), self.cfg.set_of(addr))
                self.set_partial[key] = (now, line)
            self.write_windows.setdefault(line, []).append([piece.mask, txn.issue, None, txn])

    def read_done(self, txn, now):
        states = self.pieces.pop(id(txn), None)
        self.port_reads.get(txn.port, {}).pop(id(txn), None)
        if txn.error:
            sample_read_kind("answered_at_port")
            return
        if states is None:
            return
        for state, resp in zip(states, self._piece_responses(txn)):
            line = state["line"]
            started = self.last_ar.get(line, -1)
            if resp in (Resp.SLVERR, Resp.DECERR) and line in self.failed_fills:
                kind = "fill_error"
            elif state["reading"]:
                kind = "secondary"
            elif state["writing"]:
                kind = "behind_memory_write"
            elif started >= txn.issue:
                kind = "miss"
            else:
                kind = "hit"
            sample_read_kind(kind)
        if txn.req.lock:
            if txn.exclusive:
                ok = txn.responses and txn.responses[0] == Resp.EXOKAY
                sample_exclusive("read_exokay" if ok else "read_error")
            else:
                sample_exclusive("read_across_lines")

    def _piece_responses(self, txn):
        out = {}
        for beat_index, piece in enumerate(txn.piece_of_beat):
            out.setdefault(piece, txn.responses[beat_index] if beat_index < len(txn.responses)
                           else Resp.OKAY)
        return [out[index] for index in sorted(out)]

    def write_done(self, txn, resp, buser, now):
        states = self.pieces.pop(id(txn), None)
        user = User.decode(txn.req.user)
        if txn.error:
            sample_write_kind("answered_at_port")
            if user.atomic:
                sample_atomic_malformed(_malformed_reason(txn))
                if 1 <= user.atomic <= 10:
                    sample_atomic(user.atomic, 64 if txn.req.size >= 3 else 32, "malformed")
            return
        if txn.op:
            bits = _operand_bits(txn.op, txn.req.size)
            if resp != Resp.OKAY:
                outcome = "error_response"
            elif txn.op == AtomicOp.CAS:
                outcome = "cas_swapped" if _cas_swapped(txn, buser) else "cas_kept"
            else:
                outcome = "okay"
            sample_atomic(txn.op, bits, outcome)
        if txn.req.lock:
            if not txn.exclusive:
                sample_exclusive("write_across_lines")
            else:
                sample_exclusive("write_exokay" if resp == Resp.EXOKAY else "write_failed")
        if states is None:
            return
        io = self.cfg.is_io_port(txn.port)
        for state, piece in zip(states, txn.pieces):
            line = piece.line
            started = self.last_ar.get(line, -1)
            full = piece.mask == FULL_STROBES
            if resp in (Resp.SLVERR, Resp.DECERR) and line in self.failed_fills:
                kind = "fill_error"
                if not full and not txn.op:
                    sample_hazard("9_partial_write_miss_fill_error")
            elif state["reading"]:
                kind = "joined_miss"
            elif started >= txn.issue:
                kind = "fetch_merge"
            else:
                kind = "full_line_no_read" if full else "partial_no_read"
            sample_write_kind(kind)
            if not txn.op and user.stash:
                if not io:
                    sample_stash("ignored_on_core_port")
                elif user.hint == Hint.NO_ALLOCATE:
                    sample_stash("no_allocate")
                elif kind == "fetch_merge":
                    sample_stash("partial_fetch_merge")
                elif kind == "full_line_no_read":
                    sample_stash("full_line_no_read")
                elif kind in ("partial_no_read", "joined_miss"):
                    sample_stash("partial_hit")
        for windows in self.write_windows.values():
            for window in windows:
                if window[3] is txn:
                    window[2] = now

    # Memory traffic

    def mem_ar(self, slice_index, addr, now):
        line = addr >> LINE_SHIFT
        requester = "no_allocate_read" if self.last_request.get(line) else None
        self.mem_read[line] = (now, requester)
        self.last_ar[line] = now
        self.joined[line] = 0
        # Every MSHR busy while a request of the slice still waits for a line of its own
        reads = [l for l in self.mem_read if self.cfg.slice_of(l << LINE_SHIFT) == slice_index]
        if len(reads) >= 64:
            for states in self.pieces.values():
                if any(self.cfg.slice_of(state["line"] << LINE_SHIFT) == slice_index
                       and state["line"] not in self.mem_read for state in states):
                    sample_replay("mshr_table_full")
                    break

    def mem_r(self, slice_index, addr, resp, now):
        line = addr >> LINE_SHIFT
        self.mem_read.pop(line, None)
        self.mem_read_done[line] = now
        joined = self.joined.pop(line, 0)
        if resp != Resp.OKAY:
            self.failed_fills[line] = joined + 1
            if joined + 1 >= 8:
                sample_hazard("8_fill_error_many_requesters")
        else:
            self.failed_fills.pop(line, None)

    def mem_aw(self, slice_index, addr, now):
        line = addr >> LINE_SHIFT
        self.mem_write[line] = now
        self.mem_write_lines.setdefault(slice_index, []).append(line)
        self.mem_write_wait.setdefault(slice_index, set()).add(line)
        self._pair(slice_index, now)
        # The write-back buffer holds a write until its W is accepted, the tracking table until B
        waiting = len(self.mem_write_wait[slice_index])
        self.max_write_wait[slice_index] = max(self.max_write_wait.get(slice_index, 0), waiting)
        if waiting >= WRITE_BACK_ENTRIES:
            sample_replay("write_back_buffer_full")
        tracked = sum(1 for l in self.mem_write if self.cfg.slice_of(l << LINE_SHIFT) == slice_index)
        if tracked >= 64:
            sample_replay("write_tracking_full")

    def mem_w(self, slice_index, strb, now):
        # AW and W of one memory write may come in either order; W follows AW order
        self.mem_write_strobes.setdefault(slice_index, []).append((strb, now))
        self._pair(slice_index, now)

    def _pair(self, slice_index, now):
        lines = self.mem_write_lines.get(slice_index)
        strobes = self.mem_write_strobes.get(slice_index)
        while lines and strobes:
            line = lines.pop(0)
            strb, w_cycle = strobes.pop(0)
            self.mem_write_wait[slice_index].discard(line)
            self._write_around(slice_index, line, strb, w_cycle)

    def _write_around(self, slice_index, line, strb, now):
        """A memory write carrying exactly the bytes of a recent port write is its write-around."""
        for window in self.write_windows.get(line, []):
            mask, start, end, txn = window
            user = User.decode(txn.req.user)
            around = (mask != FULL_STROBES or user.hint == Hint.NO_ALLOCATE
                      or (self.cfg.is_io_port(txn.port) and not user.stash))
            if not (around and mask == strb and mask):
                continue
            recent = end is None or now - end <= 400
            # A no-allocate write may wait in the buffer for as long as memory holds W
            held = txn.op == 0 and user.hint == Hint.NO_ALLOCATE and end is not None and end < now
            if not (recent or held):
                continue
            if recent:
                sample_write_kind("write_around")
                if txn.op == 0 and user.stash:
                    sample_stash("written_around")
            if held:
                self._buffer_hold(slice_index, end, now)
            window[3] = None
            break
        self.write_windows[line] = [w for w in self.write_windows.get(line, []) if w[3] is not None]

    def _buffer_hold(self, slice_index, start, end):
        """A no-allocate write written around was answered at the port at `start`, after its
        slice had committed it to a write-back entry, and memory accepted its W at `end`, so it
        held an entry all that time. As many holds at one cycle as the buffer has entries fill it.
        """
        holds = self.buffer_holds.setdefault(slice_index, [])
        holds.append((start, end))
        for cycle in [start] + [s for s, _ in holds if start < s < end]:
            if sum(1 for s, e in holds if s <= cycle < e) >= WRITE_BACK_ENTRIES:
                sample_replay("write_back_buffer_full")
                break

    def mem_b(self, slice_index, addr, now):
        self.mem_write.pop(addr >> LINE_SHIFT, None)

    def prune(self, now, horizon=2000):
        for line in [l for l, windows in self.write_windows.items()
                     if all(w[2] is not None and now - w[2] > horizon for w in windows)]:
            del self.write_windows[line]
        for table in (self.partial_writes, self.mem_read_done):
            for line in [l for l, cycle in table.items() if now - cycle > horizon]:
                del table[line]
        for key in [k for k, value in self.set_partial.items() if now - value[0] > horizon]:
            del self.set_partial[key]
        for line in [l for l, value in self.excl_writes.items() if now - value[1] > horizon]:
            del self.excl_writes[line]
        if len(self.last_request) > 100_000:
            self.last_request.clear()
        for slice_index, holds in self.buffer_holds.items():
            self.buffer_holds[slice_index] = [h for h in holds if now - h[1] <= horizon]


def _operand_bits(op, size):
    nbytes = (1 << size) // 2 if op == AtomicOp.CAS else 1 << size
    return 8 * nbytes


def _cas_swapped(txn, old):
    nbytes = (1 << txn.req.size) // 2
    lane = txn.req.addr % 64
    data = txn.wbeats[0][0]
    compare = (data >> (8 * lane)) & ((1 << (8 * nbytes)) - 1)
    return compare == old


def _malformed_reason(txn):
    req = txn.req
    user = User.decode(req.user)
    if user.atomic > 10:
        return "opcode"
    if req.lock:
        return "lock"
    if req.length:
        return "length"
    if req.burst not in (Burst.INCR, Burst.WRAP):
        return "burst"
    if req.size not in ((3, 4) if user.atomic == AtomicOp.CAS else (2, 3)):
        return "size"
    return "alignment"


def report(path):
    """Write the coverage database and return {cover point: percent}."""
    coverage_db.export_to_yaml(filename=str(path))
    return {name: item.cover_percentage for name, item in coverage_db.items()
            if "." in name and name.count(".") == 2}
