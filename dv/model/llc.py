"""Transaction-level model of the cache as seen at its request ports.

The testbench reports every handshake on the request ports with its cycle
number and the model checks each response as it arrives: per-ID order, beat
count and RLAST, RRESP and BRESP, BUSER, and read data against the values the
specification allows.  Allocation and replacement only change timing, so the
model keeps no tags.  The one thing it tracks about the cache is whether a
line could be in it, since that decides whether a memory read error is seen.
Directed tests that need exact partition counters attach a PartitionLedger,
which is given every line request as it is reported.
"""

import hashlib
from collections import deque
from dataclasses import dataclass, field
from itertools import product

from . import atomic as alu
from .axi import (
    AtomicOp,
    Burst,
    Hint,
    Request,
    Resp,
    User,
    byte_mask,
    expand,
    port_error,
    split_lines,
    worst,
)
from .config import GRANULE_BYTES, LINE_BYTES, LINE_SHIFT, KnConfig
from .exclusive import ExclusiveMonitors
from .ledger import LedgerLimit, PartitionLedger
from .store import FULL_MASK, ModelError, OrderStore, Record


def initial_line(seed, line):
    """Memory content of a line never written: a fixed pattern of seed and address."""
    return hashlib.blake2b(f"{seed}:{line}".encode(), digest_size=LINE_BYTES).digest()


def _beats(req, error):
    """Beats of a request; an answered-at-port burst only needs its count right."""
    if error:
        return expand(req.addr, req.length, req.size, Burst.FIXED)
    return expand(req.addr, req.length, req.size, req.burst)


def granule_mask(granule):
    return ((1 << GRANULE_BYTES) - 1) << (granule * GRANULE_BYTES)


@dataclass(eq=False)
class _Txn:
    """What a read and a write burst have in common."""

    port: int
    axid: int
    req: Request
    issue: int
    beats: list
    error: str = None
    exclusive: bool = False

    @property
    def user(self):
        return User.decode(self.req.user)


@dataclass(eq=False)
class ReadTxn(_Txn):
    monitor: object = None
    next_beat: int = 0
    responses: list = field(default_factory=list)
    piece_of_beat: list = field(default_factory=list)
    piece_image: dict = field(default_factory=dict)


@dataclass(eq=False)
class WriteTxn(_Txn):
    op: int = 0
    seq: int = 0
    wbeats: list = field(default_factory=list)
    pieces: list = field(default_factory=list)
    data_time: int = None
    complete: int = None


@dataclass(eq=False)
class WritePiece:
    """One line request of a write burst."""

    line: int
    mask: int
    record: Record
    clear: object


@dataclass
class PortState:
    reads: dict = field(default_factory=dict)
    writes: dict = field(default_factory=dict)
    awaiting_data: deque = field(default_factory=deque)
    r_burst: ReadTxn = None


@dataclass
class Deferred:
    line: int
    mask: int
    data: bytes
    issue: int
    sample: int
    what: str
    exclude: object = None


class LlcModel:
    def __init__(self, cfg=KnConfig(), seed=1, port_order=True, initial=None):
        self.cfg = cfg
        self.seed = seed
        self.initial = initial or (lambda line: initial_line(seed, line))
        self.store = OrderStore(self.initial, port_order)
        self.monitors = ExclusiveMonitors(cfg.slice_of)
        self.ports = [PortState() for _ in range(cfg.num_ports)]
        self.deferred = []
        self.now = 0
        self.seq = {}
        self.read_errors = {}
        self.write_errors = {}
        self.poison = {}
        self.tag_errors = set()
        self.corrected = 0
        self.installs = {}
        self.installed_lines = {}
        self.lookups = {}
        self.ledger = None
        self.events = 0
        self.completed_reads = 0
        self.completed_writes = 0

    # Injected faults

    def inject_read_error(self, addr, resp=Resp.SLVERR):
        self.read_errors[addr >> LINE_SHIFT] = Resp(resp)

    def inject_write_error(self, addr, resp=Resp.SLVERR, memory=None):
        """Memory refuses writes of the line; `memory` is what it holds meanwhile."""
        line = addr >> LINE_SHIFT
        self.write_errors[line] = Resp(resp)
        self.store.make_uncertain(line, memory)

    def clear_memory_errors(self):
        self.read_errors.clear()
        self.write_errors.clear()

    def inject_ecc(self, addr, granule, bits):
        """A data error in a cached line: one bit is corrected, two poison the granule."""
        if bits == 1:
            self.corrected += 1
        elif bits == 2:
            self.poison.setdefault(addr >> LINE_SHIFT, set()).add(granule)
        else:
            raise ValueError("SECDED sees one or two flipped bits")

    def inject_tag_error(self, addr):
        """A double-bit tag error waits in the set of `addr`: its next lookup gets SLVERR."""
        self.tag_errors.add(self._set_key(addr >> LINE_SHIFT))

    def clear_tag_errors(self):
        self.tag_errors.clear()

    def _set_key(self, line):
        addr = line << LINE_SHIFT
        return self.cfg.slice_of(addr), self.cfg.set_of(addr)

    def _tag_error(self, line):
        return bool(self.tag_errors) and self._set_key(line) in self.tag_errors

    # Cache presence

    def _installs(self, txn, line, full):
        """Note an access that may leave the line in the cache."""
        user = txn.user
        if isinstance(txn, ReadTxn):
            may = user.hint != Hint.NO_ALLOCATE
            fetch = True
        else:
            io = self.cfg.is_io_port(txn.port)
            if txn.op:
                # Atomics allocate like partial writes, so no-allocate ones write around
                may, fetch = user.hint != Hint.NO_ALLOCATE, True
            elif io:
                may, fetch = user.stash and user.hint != Hint.NO_ALLOCATE, not full
            else:
                may, fetch = user.hint != Hint.NO_ALLOCATE, not full
        if may:
            # A miss forwarded from a write-back entry allocates even while memory fails
            # the line, so the quota bound counts the line either way
            key = (self.cfg.slice_of(line << LINE_SHIFT), user.partition)
            self.installed_lines.setdefault(key, set()).add(line)
        if may and not (fetch and line in self.read_errors):
            self.installs.setdefault(line, []).append(txn.issue)

    def _ledger_check(self, txn, line):
        """The ledger knows the outcome only of requests that are always performed."""
        reason = None
        if txn.req.lock:
            reason = "an exclusive access"
        elif line in self.read_errors or line in self.write_errors:
            reason = "a line with memory errors"
        elif self.poison.get(line) or self._tag_error(line):
            reason = "a line with an uncorrectable error"
        if reason is not None:
            raise LedgerLimit(f"port {txn.port} line {line << LINE_SHIFT:#x}: the partition ledger "
                              f"cannot follow {reason}")

    def could_be_cached(self, line, time):
        return any(t <= time for t in self.installs.get(line, []))

    def _fetches(self, txn, mask):
        """True when a write miss of this piece reads memory first."""
        if mask == FULL_MASK and not txn.op:
            return False
        if txn.op:
            return True
        if txn.user.hint == Hint.NO_ALLOCATE:
            return False
        if self.cfg.is_io_port(txn.port):
            return txn.user.stash
        return True

    # Read address and data

    def ar(self, port, axid, addr, length, size, burst, lock=0, user=0, time=0):
        self._tick(time)
        req = Request(addr, length, size, burst, lock, user)
        error = port_error(req, write=False)
        beats = _beats(req, error)
        txn = ReadTxn(port, axid, req, time, beats, error)
        lines = {beat.line for beat in beats}
        txn.exclusive = bool(lock) and len(lines) == 1 and not error
        for index, piece in enumerate(split_lines(beats)):
            txn.piece_of_beat.extend([index] * len(piece.beats))
            if not error:
                self._count_lookup(piece.line, txn.user.partition)
                self._installs(txn, piece.line, False)
                if self.ledger is not None:
                    self._ledger_check(txn, piece.line)
                    self.ledger.read(port, piece.line, user)
            if txn.exclusive:
                txn.monitor = self.monitors.read(port, axid, next(iter(lines)), time)
        self.ports[port].reads.setdefault(axid, deque()).append(txn)
        return txn

    def _fill_options(self, line, time):
        """A line with an injected read error answers with it, or OKAY while the line could be cached."""
        if line not in self.read_errors:
            return {Resp.OKAY}
        options = {self.read_errors[line]}
        if self.could_be_cached(line, time):
            options.add(Resp.OKAY)
        return options

    def _read_options(self, txn, beat, time):
        if txn.error:
            return {Resp.SLVERR}
        line = beat.line
        options = set()
        if self.poison.get(line):
            options.add(Resp.SLVERR)
        else:
            options |= self._fill_options(line, time)
        if txn.exclusive and Resp.OKAY in options:
            options.discard(Resp.OKAY)
            options.add(Resp.EXOKAY)
        if self._tag_error(line):
            options.add(Resp.SLVERR)
        return options

    def r(self, port, rid, data, resp, last, time):
        self._tick(time)
        state = self.ports[port]
        if state.r_burst is not None and state.r_burst.axid != rid:
            raise ModelError(
                f"port {port}: R beat of ID {rid:#x} inside the burst of ID {state.r_burst.axid:#x}")
        queue = state.reads.get(rid)
        if not queue:
            raise ModelError(f"port {port}: R beat of ID {rid:#x} with no read outstanding")
        txn = queue[0]
        beat = txn.beats[txn.next_beat]
        final = txn.next_beat == len(txn.beats) - 1
        what = f"port {port} read ID {rid:#x} addr {txn.req.addr:#x} beat {beat.index}"
        if bool(last) != final:
            raise ModelError(f"{what}: RLAST {int(bool(last))}, expected {int(final)}")
        options = self._read_options(txn, beat, time)
        if Resp(resp) not in options:
            raise ModelError(
                f"{what}: RRESP {Resp(resp).name}, allowed {sorted(o.name for o in options)}")
        image = data.to_bytes(LINE_BYTES, "little") if isinstance(data, int) else bytes(data)
        piece = txn.piece_of_beat[txn.next_beat]
        if txn.error:
            if any(image):
                raise ModelError(f"{what}: data of an error beat is not zero")
        elif Resp(resp) in (Resp.OKAY, Resp.EXOKAY):
            # Every beat carries its whole line, and the beats of one line
            # request come from one lookup.
            first = txn.piece_image.get(piece)
            if first is None:
                txn.piece_image[piece] = (image, Resp(resp))
                self._check_read(beat.line, FULL_MASK, image, txn.issue, time, what)
            elif first != (image, Resp(resp)):
                raise ModelError(f"{what}: beats of one line request differ")
        txn.responses.append(Resp(resp))
        txn.next_beat += 1
        state.r_burst = None if final else txn
        if final:
            queue.popleft()
            self.completed_reads += 1
            if self.completed_reads % 1024 == 0:
                self.prune()
            if txn.monitor is not None:
                txn.monitor.complete = time
                self._exclusive_read_done(txn)

    def _exclusive_read_done(self, txn):
        """A failed fill sets no monitor; after any other error the monitor is open."""
        resp = txn.responses[0]
        if resp == Resp.EXOKAY:
            return
        line = txn.beats[0].line
        if resp in (Resp.SLVERR, Resp.DECERR) and self.read_errors.get(line) == resp:
            self.monitors.drop(txn.monitor)
        else:
            txn.monitor.certain = False

    def _check_read(self, line, mask, image, issue, sample, what, exclude=None):
        if self.store.ready(line, mask, sample, exclude):
            self.store.check(line, mask, image, issue, sample, what, exclude)
        else:
            self.deferred.append(Deferred(line, mask, image, issue, sample, what, exclude))

    def _retry_deferred(self):
        waiting = []
        for item in self.deferred:
            if self.store.ready(item.line, item.mask, item.sample, item.exclude):
                self.store.check(item.line, item.mask, item.data, item.issue, item.sample,
                                 item.what, item.exclude)
            else:
                waiting.append(item)
        self.deferred = waiting

    # Write address, data and response

    def aw(self, port, axid, addr, length, size, burst, lock=0, user=0, time=0):
        self._tick(time)
        req = Request(addr, length, size, burst, lock, user)
        error = port_error(req, write=True)
        beats = _beats(req, error)
        txn = WriteTxn(port, axid, req, time, beats, error)
        txn.op = 0 if error else User.decode(user).atomic
        lines = {beat.line for beat in beats}
        txn.exclusive = bool(lock) and len(lines) == 1 and not error
        self.ports[port].writes.setdefault(axid, deque()).append(txn)
        self.ports[port].awaiting_data.append(txn)
        return txn

    def w(self, port, data, strb, last, time):
        """A W handshake; the port takes W beats only for writes whose AW it took."""
        self._tick(time)
        state = self.ports[port]
        if not state.awaiting_data:
            raise ModelError(f"port {port}: W beat accepted before its AW")
        self._take_w(state, data, strb, last, time)

    def _take_w(self, state, data, strb, last, time):
        txn = state.awaiting_data[0]
        txn.wbeats.append((data, strb))
        final = len(txn.wbeats) == len(txn.beats)
        if bool(last) != final:
            raise ModelError(
                f"port {txn.port} write ID {txn.axid:#x}: WLAST {int(bool(last))} on beat "
                f"{len(txn.wbeats) - 1} of {len(txn.beats)}")
        if final:
            state.awaiting_data.popleft()
            txn.data_time = time
            self._write_data_done(txn)

    def _write_data_done(self, txn):
        """All W beats are in: build the line requests the write may apply."""
        if txn.error:
            return
        strobes = {beat.index: (data, strb) for beat, (data, strb) in zip(txn.beats, txn.wbeats)}
        for run in split_lines(txn.beats):
            line = run.line
            mask = 0
            image = bytearray(LINE_BYTES)
            for beat in run.beats:
                data, strb = strobes[beat.index]
                beat_image = data.to_bytes(LINE_BYTES, "little") if isinstance(data, int) else bytes(data)
                valid = byte_mask([beat], line)
                written = valid if txn.op else valid & strb
                mask |= written
                for index in range(LINE_BYTES):
                    if (written >> index) & 1:
                        image[index] = beat_image[index]
            self._count_lookup(line, txn.user.partition)
            self._installs(txn, line, mask == FULL_MASK)
            if self.ledger is not None:
                self._ledger_check(txn, line)
                self.ledger.write(txn.port, line, txn.req.user, mask == FULL_MASK)
            if txn.op:
                nbytes, _, _ = alu.operands(txn.op, txn.req.addr, txn.req.size, txn.wbeats[0][0])
                mask = ((1 << nbytes) - 1) << (txn.req.addr % LINE_BYTES)
            port_seq = self.seq.get(txn.port, 0) + 1
            self.seq[txn.port] = port_seq
            record = Record(line, mask, image, txn.issue, txn.port, txn.axid, port_seq,
                            kind="atomic" if txn.op else "write",
                            label=f"p{txn.port}/id{txn.axid:#x}/t{txn.issue}")
            piece = WritePiece(line, mask, record, None)
            txn.pieces.append(piece)
            if mask:
                self.store.add(record)
            options = self._write_options(txn, piece)
            performed = {applied for _, applied in options}
            # An exclusive write that must pass now can still fail, because a write
            # to the line issued after it may be applied first and clear its monitor
            # (*Knighton-LLC interface*, "Requests that meet"). Its B decides.
            final = performed == {True} and not txn.exclusive
            # Only a write that is performed clears the monitors of its line.
            piece.clear = self.monitors.clear(line, txn.issue, certain=final)
            if mask and not txn.op and final:
                self.store.settle(record, applied=True, certain=len(options) == 1)
        self._retry_deferred()

    def _write_options(self, txn, piece):
        """(response, performed) pairs a write line request may end with."""
        line, mask = piece.line, piece.mask
        options = self._write_options_untagged(txn, piece)
        if self._tag_error(line) and (Resp.SLVERR, False) not in options:
            options.append((Resp.SLVERR, False))
        return options

    def _write_options_untagged(self, txn, piece):
        line, mask = piece.line, piece.mask
        if txn.exclusive:
            may_pass, may_fail = self.monitors.outcomes(
                txn.port, txn.axid, line, txn.issue, self.now, exclude=piece.clear)
            options = []
            if may_pass:
                options.append((Resp.EXOKAY, True))
            if may_fail:
                options.append((Resp.OKAY, False))
            return options
        if txn.req.lock:
            return [(Resp.OKAY, False)]
        poisoned = self.poison.get(line, set())
        partial = [g for g in poisoned
                   if mask & granule_mask(g) and mask & granule_mask(g) != granule_mask(g)]
        if partial:
            return [(Resp.SLVERR, True)]
        if line in self.read_errors:
            # Any write that meets a pending miss of the line joins it and gets
            # the fill's response, whatever it would do on its own
            options = [(self.read_errors[line], False)]
            if (not self._fetches(txn, mask) or self.could_be_cached(line, self.now)
                    or self._may_write_around(txn)):
                options.append((Resp.OKAY, True))
            return options
        return [(Resp.OKAY, True)]

    def _may_write_around(self, txn):
        """A write miss served without allocation goes to memory, an atomic one still fetches.

        Any write can be served so, because its set may have no candidate or its partition
        may be at its quota (*Knighton-LLC interface*, "Victims"), and a stash miss may find
        its own partition at its stash quota ("Stashing"). A stash hit is always written in
        place, whichever partition's quota is full. The model keeps no tags, so it allows a
        write-around for every write miss.
        """
        return not txn.op

    def b(self, port, bid, resp, buser=0, time=0):
        self._tick(time)
        queue = self.ports[port].writes.get(bid)
        if not queue:
            raise ModelError(f"port {port}: B of ID {bid:#x} with no write outstanding")
        txn = queue[0]
        what = f"port {port} write ID {bid:#x} addr {txn.req.addr:#x}"
        if txn.data_time is None:
            raise ModelError(f"{what}: B before the last W beat")
        queue.popleft()
        txn.complete = time
        resp = Resp(resp)
        if txn.error:
            self._expect(what, resp, {Resp.SLVERR}, buser, 0)
        elif txn.op:
            self._atomic_response(txn, resp, buser, time, what)
        else:
            self._write_response(txn, resp, buser, time, what)
        for piece in txn.pieces:
            if piece.clear is not None:
                piece.clear.complete = time
        self.completed_writes += 1
        self._retry_deferred()
        if self.completed_writes % 256 == 0:
            self.prune()

    def _expect(self, what, resp, allowed, buser, expected_user):
        if resp not in allowed:
            raise ModelError(f"{what}: BRESP {resp.name}, allowed {sorted(a.name for a in allowed)}")
        if buser != expected_user:
            raise ModelError(f"{what}: BUSER {buser:#x}, expected {expected_user:#x}")

    def _write_response(self, txn, resp, buser, time, what):
        per_piece = [self._write_options(txn, piece) for piece in txn.pieces]
        combos = list(product(*per_piece))
        allowed = {worst([o[0] for o in combo]) for combo in combos} if combos else {Resp.OKAY}
        if txn.exclusive and resp not in allowed:
            line = txn.pieces[0].line
            what += (f" (issued {txn.issue}, monitor history of line {line << LINE_SHIFT:#x}: "
                     f"{self.monitors.history(txn.port, txn.axid, line)})")
        self._expect(what, resp, allowed, buser, 0)
        combos = [combo for combo in combos if worst([o[0] for o in combo]) == resp]
        for index, piece in enumerate(txn.pieces):
            record = piece.record
            choices = {combo[index][1] for combo in combos}
            if choices == {True}:
                piece.clear.certain = True
                self._heal(piece.line, piece.mask)
            elif choices == {False}:
                self.monitors.clears[piece.line].remove(piece.clear)
            if not record.mask:
                continue
            self.store.complete(record, time)
            if record.settled:
                continue
            if len(choices) == 1:
                self.store.settle(record, applied=choices.pop(), certain=True)
            else:
                self.store.settle(record, applied=True, certain=False)

    def _heal(self, line, mask):
        poisoned = self.poison.get(line)
        if not poisoned:
            return
        for granule in list(poisoned):
            if mask & granule_mask(granule) == granule_mask(granule):
                poisoned.discard(granule)

    def _atomic_response(self, txn, resp, buser, time, what):
        piece = txn.pieces[0]
        line = piece.line
        record = piece.record
        mask = record.mask
        poisoned = self.poison.get(line, set())
        options = set()
        if self._tag_error(line):
            options.add(Resp.SLVERR)
        if any(mask & granule_mask(g) for g in poisoned):
            options.add(Resp.SLVERR)
        else:
            options |= self._fill_options(line, time)
        if resp not in options:
            raise ModelError(f"{what}: atomic BRESP {resp.name}, allowed {sorted(o.name for o in options)}")
        self.store.complete(record, time)
        if resp != Resp.OKAY:
            self._expect(what, resp, options, buser, 0)
            self.store.settle(record, applied=False)
            if piece.clear in self.monitors.clears.get(line, ()):
                self.monitors.clears[line].remove(piece.clear)
            return
        piece.clear.certain = True
        nbytes, operand, compare = alu.operands(txn.op, txn.req.addr, txn.req.size, txn.wbeats[0][0])
        if buser >> (nbytes * 8):
            raise ModelError(f"{what}: BUSER {buser:#x} is wider than the {nbytes}-byte operand")
        offset = txn.req.addr % LINE_BYTES
        old = bytearray(LINE_BYTES)
        old[offset:offset + nbytes] = buser.to_bytes(nbytes, "little")
        new = alu.alu(txn.op, buser, operand, compare, nbytes)
        image = bytearray(LINE_BYTES)
        image[offset:offset + nbytes] = new.to_bytes(nbytes, "little")
        self.store.settle(record, applied=True, certain=True, data=image)
        self._check_read(line, mask, bytes(old), txn.issue, time,
                         f"{what}: atomic {AtomicOp(txn.op).name} old value", exclude=record)

    # Housekeeping

    def _tick(self, time):
        self.events += 1
        if time < self.now:
            raise ValueError("events must be reported in time order")
        self.now = time

    def _count_lookup(self, line, partition):
        key = (self.cfg.slice_of(line << LINE_SHIFT), partition)
        self.lookups[key] = self.lookups.get(key, 0) + 1

    def oldest_active(self):
        oldest = self.now
        for state in self.ports:
            for queue in state.reads.values():
                for txn in queue:
                    oldest = min(oldest, txn.issue)
            for queue in state.writes.values():
                for txn in queue:
                    if txn.op:
                        oldest = min(oldest, txn.issue)
        for item in self.deferred:
            oldest = min(oldest, item.issue)
        return oldest

    def prune(self):
        self.store.prune(self.oldest_active())

    def outstanding(self):
        count = 0
        for state in self.ports:
            count += sum(len(q) for q in state.reads.values())
            count += sum(len(q) for q in state.writes.values())
        return count

    def finish(self):
        """Everything issued was answered and every deferred read was checked."""
        self._retry_deferred()
        problems = []
        for port, state in enumerate(self.ports):
            for axid, queue in state.reads.items():
                if queue:
                    problems.append(f"port {port}: {len(queue)} reads of ID {axid:#x} unanswered")
            for axid, queue in state.writes.items():
                if queue:
                    problems.append(f"port {port}: {len(queue)} writes of ID {axid:#x} unanswered")
            if state.awaiting_data:
                problems.append(f"port {port}: {len(state.awaiting_data)} writes lack W beats")
        if self.deferred:
            problems.append(f"{len(self.deferred)} read checks still wait for writes")
        if problems:
            raise ModelError("; ".join(problems))

    def abandon(self):
        """A block reset drops every transaction in flight.

        A write caught in flight may or may not have reached the cache, so its
        record stays as an uncertain candidate.
        """
        for records in self.store.lines.values():
            for record in list(records):
                if not record.settled:
                    record.settled = True
                    record.certain = False
                if record.complete is None:
                    record.complete = self.now
                    record.mark_effect(self.now)
        for state in self.ports:
            state.reads.clear()
            state.writes.clear()
            state.awaiting_data.clear()
            state.r_burst = None
        self.deferred = []

    def reset(self, memory_line, lines=None):
        """Start again from the memory content after a block reset.

        Dirty lines of the cache are lost, so the bytes of every line the model
        knows are taken from `memory_line(line_addr)`, the memory models' content.
        """
        self.abandon()
        for line in list(lines if lines is not None else self.store.lines):
            self.store.reset_line(line, memory_line(line << LINE_SHIFT))
        self.monitors = ExclusiveMonitors(self.cfg.slice_of)
        self.poison.clear()
        self.tag_errors.clear()
        self.installs.clear()
        self.installed_lines.clear()
        self.lookups.clear()
        if self.ledger is not None:
            self.ledger = PartitionLedger(self.cfg)

    def invalidated(self, memory_line, lines):
        """After a completed invalidation: the lines hold what memory holds."""
        for line in lines:
            self.store.reset_line(line, memory_line(line << LINE_SHIFT))
            self.installs.pop(line, None)
            self.poison.pop(line, None)
        if self.ledger is not None:
            self.ledger.invalidate(lines)

    def lost_granules(self, addr, memory_line):
        """A poisoned line left the cache: its poisoned granules hold what memory holds."""
        line = addr >> LINE_SHIFT
        granules = self.poison.pop(line, set())
        current = self.line_value(addr)
        if current is None:
            raise ModelError(f"line {addr:#x} has no settled value to keep")
        image = bytearray(current)
        memory = memory_line(addr)
        for granule in granules:
            image[granule * GRANULE_BYTES:(granule + 1) * GRANULE_BYTES] = (
                memory[granule * GRANULE_BYTES:(granule + 1) * GRANULE_BYTES])
        self.store.reset_line(line, bytes(image))

    def known_lines(self):
        return sorted(self.store.lines)

    def check_memory_line(self, addr, data, what="memory"):
        """After a full clean, memory must hold a value every read could still return."""
        line = addr >> LINE_SHIFT
        sets = self.store.value_sets(line, self.now + 1)
        for index in range(LINE_BYTES):
            if data[index] not in sets[index]:
                raise ModelError(
                    f"{what}: byte {addr + index:#x} is {data[index]:#04x}, "
                    f"allowed {sorted(sets[index])}")

    def line_value(self, addr):
        """The line as a read now would see it, when every byte has one allowed value."""
        sets = self.store.value_sets(addr >> LINE_SHIFT, self.now + 1)
        if any(len(s) != 1 for s in sets):
            return None
        return bytes(next(iter(s)) for s in sets)
