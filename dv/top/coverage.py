"""Cover points of the top-level test plan, sampled by the bus monitor."""

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model import Burst, Resp, User, split_lines
from model.axi import Request, expand, port_error

LENGTHS = [0, 1, 2, 3, "long"]
SIZES = list(range(7))
BURSTS = ["FIXED", "INCR", "WRAP"]


def _length(req):
    return req["length"] if req["length"] <= 3 else "long"


def _pieces(req):
    if port_error(_request(req), req["write"]):
        return 0
    return len(split_lines(expand(req["addr"], req["length"], req["size"], req["burst"])))


def _request(req):
    return Request(req["addr"], req["length"], req["size"], req["burst"], req["lock"], req["user"])


@CoverPoint("top.request.kind", xf=lambda req: "write" if req["write"] else "read",
            bins=["read", "write"])
@CoverPoint("top.request.length", xf=_length, bins=LENGTHS)
@CoverPoint("top.request.size", xf=lambda req: req["size"], bins=SIZES)
@CoverPoint("top.request.burst", bins=BURSTS,
            xf=lambda req: Burst(req["burst"]).name if req["burst"] < 3 else "RESERVED")
@CoverPoint("top.request.unaligned", xf=lambda req: bool(req["addr"] % (1 << req["size"])),
            bins=[False, True])
@CoverPoint("top.request.line_requests", xf=_pieces, bins=[0, 1, 2, 3, 4])
@CoverPoint("top.request.port", xf=lambda req: req["port"], bins=list(range(10)))
@CoverPoint("top.request.slice", xf=lambda req: req["slice"], bins=list(range(16)))
@CoverPoint("top.request.hint", xf=lambda req: User.decode(req["user"]).hint, bins=[0, 1, 2, 3])
@CoverPoint("top.request.exclusive", xf=lambda req: bool(req["lock"]), bins=[False, True])
@CoverPoint("top.request.stash", xf=lambda req: req["write"] and User.decode(req["user"]).stash,
            bins=[False, True])
@CoverPoint("top.request.atomic", xf=lambda req: User.decode(req["user"]).atomic if req["write"] else 0,
            bins=list(range(16)))
@CoverCross("top.request.shape", items=["top.request.burst", "top.request.length", "top.request.size"])
def sample_request(req):
    pass


@CoverPoint("top.read.resp", xf=lambda resp: Resp(resp).name, bins=[r.name for r in Resp])
def sample_read_resp(resp):
    pass


@CoverPoint("top.write.resp", xf=lambda resp: Resp(resp).name, bins=[r.name for r in Resp])
def sample_write_resp(resp):
    pass


@CoverPoint("top.memory.read_resp", xf=lambda resp: Resp(resp).name,
            bins=["OKAY", "SLVERR", "DECERR"])
def sample_memory_read(resp):
    pass


@CoverPoint("top.memory.write_resp", xf=lambda resp: Resp(resp).name,
            bins=["OKAY", "SLVERR", "DECERR"])
def sample_memory_write(resp):
    pass


@CoverPoint("top.memory.strobes", xf=lambda strb: "full" if strb == (1 << 64) - 1 else
            ("none" if strb == 0 else "partial"), bins=["full", "partial", "none"])
def sample_memory_strobes(strb):
    pass


@CoverPoint("top.id.outstanding", xf=lambda depth: min(depth, 8), bins=list(range(1, 9)))
def sample_same_id_depth(depth):
    pass


def report(path):
    """Write the coverage database and return {cover point: percent}."""
    coverage_db.export_to_yaml(filename=str(path))
    return {name: item.cover_percentage for name, item in coverage_db.items()
            if "." in name and name.count(".") == 2}
