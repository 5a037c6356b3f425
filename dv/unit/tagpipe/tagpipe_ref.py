"""Reference of the slice request policy, written from the interface specification.

The reference holds tags, RRIP state, partition counters and exclusive monitors
for one slice.  For each operation that the tag pipe commits it predicts the
outcome (hit, secondary, allocation and victim, write-around, no-allocate
miss, exclusive failure, tag error) from its own state and from the tables of
the neighbouring units as the pipe was allowed to see them, and then applies
the operation.
"""

from tagpipe_types import OPS, DOPS, RESP, HINT

WAYS = 16
# Error log kinds of the tag events
ERR_KIND = dict(ce=2, ue=3)
SEC_MAX = 8
MONITORS = 64


class Line:
    def __init__(self, tag, part, dirty=False, stash=False):
        self.tag = tag
        self.part = part
        self.dirty = dirty
        self.stash = stash


class Partition:
    def __init__(self, lines):
        self.mask = 0xFFFF
        self.quota = lines
        self.stash_quota = lines


class Reference:
    def __init__(self, num_sets):
        self.num_sets = num_sets
        self.set_w = num_sets.bit_length() - 1
        self.tags = [[None] * WAYS for _ in range(num_sets)]
        self.rrip = [[3] * WAYS for _ in range(num_sets)]
        self.parts = [Partition(num_sets * WAYS) for _ in range(64)]
        self.monitors = []  # (port, id, line), oldest first
        self.pwr_down = 0
        self.alloc_ways = 0xFFFF
        # Tag errors injected by the test: (set, way) -> "ce" or "ue"
        self.tag_errors = {}
        # Tag error events expected at the error port: (kind, set, way)
        self.err_log = []

    # ---- helpers
    def split(self, line):
        return line & (self.num_sets - 1), line >> self.set_w

    def occupancy(self, part):
        return sum(1 for s in self.tags for e in s if e is not None and e.part == part)

    def stash_occupancy(self, part):
        return sum(1 for s in self.tags for e in s if e is not None and e.part == part and e.stash)

    def stash_full(self, part):
        return self.stash_occupancy(part) >= self.parts[part].stash_quota

    def find(self, line):
        set_, tag = self.split(line)
        for way, entry in enumerate(self.tags[set_]):
            if entry is not None and entry.tag == tag and not (self.pwr_down >> way) & 1:
                return way
        return None

    def monitor_ok(self, port, axi_id, line):
        return (port, axi_id, line) in self.monitors

    def monitor_set(self, port, axi_id, line):
        self.monitors = [m for m in self.monitors if (m[0], m[1]) != (port, axi_id)]
        if len(self.monitors) == MONITORS:
            self.monitors.pop(0)
        self.monitors.append((port, axi_id, line))

    def monitor_clear(self, line):
        self.monitors = [m for m in self.monitors if m[2] != line]

    def fill_monitors(self, line, set_pair, clear):
        """Monitor updates that wait for a good fill: the exclusive read that
        allocated, then the writes that allocated or merged."""
        if set_pair is not None:
            self.monitor_set(set_pair[0], set_pair[1], line)
        if clear:
            self.monitor_clear(line)

    def age(self, set_, cands):
        rr = self.rrip[set_]
        top = max(rr[w] for w in cands)
        for w in cands:
            rr[w] += 3 - top
        return next(w for w in cands if rr[w] == 3)

    def choose_victim(self, set_, part, pending, need_clean):
        """Victim rules of the interface specification.

        Returns ("alloc", way), ("evict", way) or ("none", None).  Aging of
        RRIP state is applied only when an allocation picks by RRPV.
        """
        cfg = self.parts[part]
        entries = self.tags[set_]
        occ = self.occupancy(part)
        powered = [w for w in range(WAYS) if not (self.pwr_down >> w) & 1]
        base = [w for w in powered if (cfg.mask >> w) & 1 and (self.alloc_ways >> w) & 1 and w not in pending]
        own = [w for w in powered if entries[w] is not None and entries[w].part == part and w not in pending]
        evictable = [w for w in own if not (need_clean and entries[w].dirty)]
        outside = [w for w in evictable if not (cfg.mask >> w) & 1]
        evict_way = (outside or evictable or [None])[0]
        if occ > cfg.quota:
            return ("evict", evict_way) if evictable else ("none", None)
        cands = base
        if occ >= cfg.quota:
            cands = [w for w in base if w in own]
            if not cands:
                return ("evict", evict_way) if evictable else ("none", None)
        if not cands:
            return ("none", None)
        invalid = [w for w in cands if entries[w] is None]
        if invalid:
            return ("alloc", invalid[0])
        return ("alloc", self.age(set_, cands))

    # ---- prediction and update
    def commit(self, op, view):
        """Predict the outcome of a committed operation and apply it.

        view gives what the pipe may know of its neighbours: mshr (line ->
        dict(idx, no_alloc, wr_reserved, count)), pending ways of the set,
        tracked lines.  Returns the expected outcome dict.
        """
        kind = op["op"]
        line = op["line"]
        set_, tag = self.split(line)
        exp = dict(mshr_alloc=None, append=None, mem_line=None, ack=None, rsp=False, dop=None, count=None,
                   wdb_free=False, stash_inc=None)
        entries = self.tags[set_]
        pending = view["pending"]

        # Tag errors found by the lookup. Pending ways are repaired one per
        # pass through the pipe, lowest way first, and the operation passes
        # again while one is left, so it commits on the pass of the last one.
        lost = []
        repairs = []
        for way in range(WAYS):
            state = self.tag_errors.pop((set_, way), None)
            if state is not None and kind != OPS["FILL_INVAL"]:
                self.err_log.append((ERR_KIND[state], set_, way))
            if state == "ue":
                if way in pending:
                    # repaired from the MSHR record, conservatively dirty
                    repairs.append(way)
                    if entries[way] is not None:
                        entries[way].dirty = True
                else:
                    lost.append(way)
                    entries[way] = None
        exp["repairs"] = repairs
        exp["passes"] = max(1, len(repairs))
        port_op = kind in (OPS["READ"], OPS["WRITE"], OPS["ATOMIC"])
        if port_op and lost:
            if kind == OPS["READ"]:
                exp["rsp"] = True
                exp["dop"] = ("READ", None)
                exp["data_line"] = line
            else:
                exp["ack"] = RESP["SLVERR"]
                exp["wdb_free"] = True
            return exp

        if kind == OPS["FILL_INVAL"]:
            entries[op["way"]] = None
            return exp

        if kind in (OPS["CLEAN"], OPS["INVAL"], OPS["CLEAN_INVAL"], OPS["SCRUB"], OPS["ECC_FIX"]):
            way = op["way"] if op["by_way"] else self.find(line)
            if way is None or entries[way] is None or (op["by_way"] and way in pending):
                return exp
            entry = entries[way]
            exp["data_line"] = (entry.tag << self.set_w) | set_
            if kind == OPS["SCRUB"]:
                exp["dop"] = ("SCRUB", way)
                return exp
            if kind == OPS["ECC_FIX"]:
                exp["dop"] = ("ECC_FIX", way)
                return exp
            if kind in (OPS["CLEAN"], OPS["CLEAN_INVAL"]) and entry.dirty:
                exp["mem_line"] = (entry.tag << self.set_w) | set_
                exp["dop"] = ("CLEAN", way)
                entry.dirty = False
            if kind in (OPS["INVAL"], OPS["CLEAN_INVAL"]):
                entries[way] = None
            return exp

        read = kind == OPS["READ"]
        write = kind == OPS["WRITE"]
        atomic = kind == OPS["ATOMIC"]
        hit_way = self.find(line)
        exp["count"] = "hit" if hit_way is not None else "miss"
        no_alloc_hint = op["hint"] == HINT["NO_ALLOC"]
        stash = write and op["io_port"] and op["stash"] and not no_alloc_hint
        part = op["part"]
        excl_fail = write and op["excl"] and not self.monitor_ok(op["port"], op["axi_id"], line)
        mshr = view["mshr"].get(line)

        if op["excl"] and mshr is not None:
            # The monitor outcome of a pending line is known only after its fill
            exp["count"] = "exclusive access committed on a pending line"
            return exp

        if excl_fail:
            exp["ack"] = RESP["OKAY"]
            exp["wdb_free"] = True
            return exp

        if mshr is not None:
            assert mshr["count"] < SEC_MAX
            exp["append"] = mshr["idx"]
            if (write or atomic) and hit_way is not None:
                entries[hit_way].dirty = True
            if write or atomic:
                exp["monitor_clear"] = True
            return exp

        if hit_way is not None:
            entry = entries[hit_way]
            exp["data_line"] = line
            if not no_alloc_hint:
                self.rrip[set_][hit_way] = 0
            if read:
                exp["rsp"] = True
                exp["dop"] = ("READ", hit_way)
                if op["excl"]:
                    self.monitor_set(op["port"], op["axi_id"], line)
                if entry.stash and not op["io_port"]:
                    entry.stash = False
                return exp
            entry.dirty = True
            self.monitor_clear(line)
            # A stash hit is charged to the line's partition, which keeps the
            # line, and only while that partition is below its stash quota
            if stash and not entry.stash and not self.stash_full(entry.part):
                entry.stash = True
                exp["stash_inc"] = entry.part
            if write and op["full_line"]:
                exp["dop"] = ("WRITE_FULL", hit_way)
                exp["ack"] = RESP["EXOKAY"] if op["excl"] else RESP["OKAY"]
            else:
                exp["dop"] = ("RMW", hit_way)
            return exp

        # Miss
        if write:
            alloc_wanted = (stash and not self.stash_full(part)) if op["io_port"] else not no_alloc_hint
        else:
            alloc_wanted = not no_alloc_hint
        choice, way = ("none", None)
        if alloc_wanted:
            choice, way = self.choose_victim(set_, part, pending, write or atomic)
        # A miss that fetches makes its monitor update when the fill is good
        if read and op["excl"]:
            exp["monitor_set"] = (op["port"], op["axi_id"])
        if write and (op["full_line"] and choice == "alloc" or choice != "alloc"):
            self.monitor_clear(line)
        elif write or atomic:
            exp["monitor_clear"] = True
        tracked = line in view["tracked"]
        if choice == "alloc":
            victim = entries[way]
            dirty_victim = victim is not None and victim.dirty
            # a victim read comes first and its records name the victim
            exp["data_line"] = line
            if dirty_victim:
                exp["mem_line"] = (victim.tag << self.set_w) | set_
                exp["data_line"] = exp["mem_line"]
            entries[way] = Line(tag, part, dirty=write or atomic, stash=stash)
            if stash:
                exp["stash_inc"] = part
            self.rrip[set_][way] = {HINT["RETAIN"]: 0, HINT["STREAM"]: 3}.get(op["hint"], 2)
            if write and op["full_line"]:
                exp["ack"] = RESP["EXOKAY"] if op["excl"] else RESP["OKAY"]
                exp["dop"] = ("WRITE_FULL", way)
            else:
                exp["mshr_alloc"] = dict(no_alloc=0, way=way, wr_reserved=0, wait_wb=int(tracked))
                if dirty_victim:
                    exp["dop"] = ("VICTIM", way)
            return exp

        if choice == "evict":
            victim = entries[way]
            if victim.dirty:
                exp["mem_line"] = (victim.tag << self.set_w) | set_
                exp["data_line"] = exp["mem_line"]
                exp["dop"] = ("VICTIM", way)
            entries[way] = None
        if write:
            exp["mem_line"] = line
            exp["data_line"] = line
            exp["ack"] = RESP["EXOKAY"] if op["excl"] else RESP["OKAY"]
            exp["dop"] = ("WRITE_AROUND", None)
        else:
            exp["mshr_alloc"] = dict(no_alloc=1, way=None, wr_reserved=int(atomic), wait_wb=int(tracked))
            if atomic:
                exp["mem_line"] = line
        return exp
