"""Rules every memory port request must follow, checked at the memory models."""

from .config import LINE_BYTES, LINE_SHIFT
from .store import ModelError


class MemoryPortChecker:
    """One slice's memory port: its own lines only, whole lines, one transaction per line."""

    def __init__(self, cfg, slice_index):
        self.cfg = cfg
        self.slice_index = slice_index
        self.reads = {}
        self.writes = {}
        self.lines_busy = {}
        self.read_count = 0
        self.write_count = 0

    def _common(self, kind, axid, addr, length, size, burst):
        what = f"memory port {self.slice_index} {kind} ID {axid} addr {addr:#x}"
        if addr % LINE_BYTES:
            raise ModelError(f"{what}: not line aligned")
        if length != 0 or size != 6 or burst != 1:
            raise ModelError(f"{what}: len {length} size {size} burst {burst}, expected 0, 6, INCR")
        if self.cfg.slice_of(addr) != self.slice_index:
            raise ModelError(f"{what}: line belongs to slice {self.cfg.slice_of(addr)}")
        return what

    def _claim(self, what, addr):
        line = addr >> LINE_SHIFT
        if self.lines_busy.get(line):
            raise ModelError(f"{what}: another memory transaction to the line is outstanding")
        self.lines_busy[line] = True

    def ar(self, axid, addr, length=0, size=6, burst=1):
        what = self._common("read", axid, addr, length, size, burst)
        if axid in self.reads:
            raise ModelError(f"{what}: read ID already outstanding")
        self._claim(what, addr)
        self.reads[axid] = addr
        self.read_count += 1

    def r(self, axid):
        addr = self.reads.pop(axid)
        self.lines_busy[addr >> LINE_SHIFT] = False

    def aw(self, axid, addr, length=0, size=6, burst=1):
        what = self._common("write", axid, addr, length, size, burst)
        if axid in self.writes:
            raise ModelError(f"{what}: write ID already outstanding")
        self._claim(what, addr)
        self.writes[axid] = addr
        self.write_count += 1

    def b(self, axid):
        addr = self.writes.pop(axid)
        self.lines_busy[addr >> LINE_SHIFT] = False

    def quiet(self):
        return not self.reads and not self.writes
