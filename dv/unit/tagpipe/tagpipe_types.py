"""Packed records of the tag-pipeline ports, MSB first as declared in kn_pkg."""

LINE_W = 42
OPS = dict(NOP=0, READ=1, WRITE=2, ATOMIC=3, CLEAN=4, INVAL=5, CLEAN_INVAL=6, SCRUB=7, ECC_FIX=8, FILL_INVAL=9)
DOPS = dict(NONE=0, READ=1, WRITE_FULL=2, RMW=3, VICTIM=4, WRITE_AROUND=5, ECC_FIX=6, SCRUB=7, CLEAN=8)
DOP_NAMES = {v: k for k, v in DOPS.items()}
CAUSES = ["NONE", "MSHR_FULL", "SEC_FULL", "MSHR_MERGE", "WB_FULL", "MTRK_FULL", "RSP_FULL", "RMW_LOCK",
          "SET_PENDING", "LINE_TRACKED", "ORDER", "NO_ALLOC_MSHR", "ERR_FULL",
          "MON_BUSY"]
RESP = dict(OKAY=0, EXOKAY=1, SLVERR=2, DECERR=3)
HINT = dict(NORMAL=0, RETAIN=1, STREAM=2, NO_ALLOC=3)


class Record:
    """A packed struct described by (name, width) fields, MSB first."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        word = int(word)
        out = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            out[name] = (word >> shift) & ((1 << width) - 1)
        return out


AMO = [("amo_op", 4), ("amo_dw", 1), ("amo_offset", 6)]
PIPE_OP = Record([("op", 4), ("port", 4), ("io_port", 1), ("axi_id", 8), ("tag", 7), ("line", LINE_W),
                  ("part", 6), ("hint", 2), ("stash", 1), ("excl", 1), ("full_line", 1), ("wdb_idx", 5)]
                 + AMO + [("by_way", 1), ("way", 4), ("mshr", 6), ("age", 12), ("replayed", 1)])
MSHR_ALLOC = Record([("line", LINE_W), ("way", 4), ("no_alloc", 1), ("part", 6), ("dirty", 1), ("stash", 1),
                     ("fwd", 1), ("fwd_idx", 5), ("wait_wb", 1), ("wr_reserved", 1), ("wr_wb_idx", 5),
                     ("wr_trk_idx", 6)])
SEC = Record([("op", 4), ("port", 4), ("axi_id", 8), ("tag", 7), ("excl", 1), ("has_wdb", 1), ("wdb_idx", 5)] + AMO)
MEM_ALLOC = Record([("line", LINE_W), ("part", 6), ("wb_idx", 5), ("trk_idx", 6)])
ACK = Record([("port", 4), ("idx", 6), ("resp", 2), ("amo_data", 64)])
DATA_OP = Record([("dop", 4), ("set", 11), ("way", 4), ("line", LINE_W), ("port", 4), ("tag", 7), ("excl_ok", 1),
                  ("victim", 1), ("wb_idx", 5), ("wdb_idx", 5)] + AMO + [("ack_late", 1), ("fix_tag", 1)])
PART_CFG = Record([("way_mask", 16), ("quota", 16), ("stash_quota", 16), ("reg_en", 1), ("rate", 12),
                   ("burst", 12)])
INJECT = Record([("tag", 1), ("double_bit", 1), ("bit0", 10), ("bit1", 10)])
STAT_REQ = Record([("kind", 3), ("part", 6)])
ERR = Record([("kind", 3), ("set", 11), ("way", 4), ("line", LINE_W), ("granule", 3), ("scrub", 1), ("resp", 2)])
