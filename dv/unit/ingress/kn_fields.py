"""Packed records of the slice interfaces, laid out as the package declares them.

A record lists its fields first to last, so the first field sits in the most
significant bits.  Values are plain integers or dicts of field values.
"""

ADDR_W = 48
LINE_W = 42
DATA_W = 512
STRB_W = 64
PORT_W = 4
PART_W = 6
ROB_W = 7
WTRK_W = 6
WDB_W = 5
WB_W = 5
MSHR_W = 6
SET_W_MAX = 11
WAY_W = 4
AGE_W = 12


class Record:
    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(w if isinstance(w, int) else w.width for _, w in fields)

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        word = 0
        for field, width in self.fields:
            sub = values.get(field, 0)
            if isinstance(width, Record):
                sub = width.pack(sub) if isinstance(sub, dict) else sub
                width = width.width
            assert 0 <= int(sub) < (1 << width), f"{self.name}.{field} = {sub} does not fit {width} bits"
            word = (word << width) | int(sub)
        return word

    def unpack(self, word):
        word = int(word)
        out = {}
        for field, width in reversed(self.fields):
            w = width.width if isinstance(width, Record) else width
            sub = word & ((1 << w) - 1)
            word >>= w
            out[field] = width.unpack(sub) if isinstance(width, Record) else sub
        return out


AMO = Record("kn_amo_t", [("op", 4), ("dw", 1), ("offset", 6)])
REQ_HDR = Record("kn_req_hdr_t", [
    ("kind", 2), ("line", LINE_W), ("part", PART_W), ("hint", 2), ("stash", 1), ("excl", 1),
    ("axi_id", 8), ("tag", ROB_W), ("amo", AMO)])
WDATA = Record("kn_wdata_t", [("data", DATA_W), ("strb", STRB_W)])
RSP_DATA = Record("kn_rsp_data_t", [("port", PORT_W), ("slot", ROB_W), ("resp", 2), ("data", DATA_W)])
RSP_ACK = Record("kn_rsp_ack_t", [("port", PORT_W), ("idx", WTRK_W), ("resp", 2), ("amo_data", 64)])
PIPE_OP = Record("kn_pipe_op_t", [
    ("op", 4), ("port", PORT_W), ("io_port", 1), ("axi_id", 8), ("tag", ROB_W), ("line", LINE_W),
    ("part", PART_W), ("hint", 2), ("stash", 1), ("excl", 1), ("full_line", 1), ("wdb_idx", WDB_W),
    ("amo", AMO), ("by_way", 1), ("way", WAY_W), ("mshr", MSHR_W), ("age", AGE_W), ("replayed", 1)])
DATA_OP = Record("kn_data_op_t", [
    ("dop", 4), ("set", SET_W_MAX), ("way", WAY_W), ("line", LINE_W), ("port", PORT_W), ("tag", ROB_W),
    ("excl_ok", 1), ("victim", 1), ("wb_idx", WB_W), ("wdb_idx", WDB_W), ("amo", AMO), ("ack_late", 1),
    ("fix_tag", 1)])
MSHR_INFO = Record("kn_mshr_info_t", [
    ("line", LINE_W), ("way", WAY_W), ("no_alloc", 1), ("part", PART_W), ("count", 4),
    ("wr_reserved", 1), ("wr_wb_idx", WB_W), ("wr_trk_idx", 6)])
SEC = Record("kn_sec_t", [
    ("op", 4), ("port", PORT_W), ("axi_id", 8), ("tag", ROB_W), ("excl", 1), ("has_wdb", 1),
    ("wdb_idx", WDB_W), ("amo", AMO)])
FILL = Record("kn_fill_t", [("mshr", MSHR_W), ("resp", 2), ("data", DATA_W)])
WB_DATA = Record("kn_wb_data_t", [("wb_idx", WB_W), ("data", DATA_W), ("strb", STRB_W)])
ERR = Record("kn_err_t", [("kind", 3), ("set", SET_W_MAX), ("way", WAY_W), ("line", LINE_W),
                                 ("granule", 3), ("scrub", 1), ("resp", 2)])
INJECT = Record("kn_inject_t", [("tag", 1), ("double_bit", 1), ("bit0", 10), ("bit1", 10)])
PART_CFG = Record("kn_part_cfg_t", [
    ("way_mask", 16), ("quota", 16), ("stash_quota", 16), ("reg_en", 1), ("rate", 12), ("burst", 12)])
SLICE_CFG = Record("kn_slice_cfg_t", [("scrub_en", 1), ("scrub_interval", 16), ("maint_share", 5),
                                      ("way_power", 16)])

# Encodings
REQ_READ, REQ_WRITE, REQ_ATOMIC = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
OP_NOP, OP_READ, OP_WRITE, OP_ATOMIC = 0, 1, 2, 3
OP_SCRUB, OP_ECC_FIX, OP_FILL_INVAL = 7, 8, 9
DOP_NONE, DOP_READ, DOP_WRITE_FULL, DOP_RMW, DOP_VICTIM = 0, 1, 2, 3, 4
DOP_WRITE_AROUND, DOP_ECC_FIX, DOP_SCRUB, DOP_CLEAN = 5, 6, 7, 8
AMO_NONE, AMO_ADD, AMO_SWAP, AMO_CAS, AMO_SMIN, AMO_SMAX = 0, 1, 2, 3, 4, 5
AMO_UMIN, AMO_UMAX, AMO_AND, AMO_OR, AMO_XOR = 6, 7, 8, 9, 10
ERR_DATA_CE, ERR_DATA_UE = 0, 1


def pack_array(record, items, count):
    """Packed array [count-1:0] of a record; element i sits at i * width."""
    word = 0
    for i in range(count):
        item = items[i] if i < len(items) else 0
        value = record.pack(item) if isinstance(item, dict) else int(item)
        word |= value << (i * record.width)
    return word


def unpack_array(record, word, count):
    word = int(word)
    mask = (1 << record.width) - 1
    return [record.unpack((word >> (i * record.width)) & mask) for i in range(count)]
