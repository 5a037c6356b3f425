"""Block configuration and the address mapping of the cache."""

from dataclasses import dataclass

LINE_BYTES = 64
LINE_SHIFT = 6
ADDR_W = 48
LINE_ADDR_W = ADDR_W - LINE_SHIFT
DATA_BYTES = 64
ID_W = 8
USER_W = 16
BUSER_W = 64
MEM_ID_W = 6
WAYS = 16
PARTITIONS = 64
MONITORS_PER_SLICE = 64
GRANULE_BYTES = 8


@dataclass(frozen=True)
class KnConfig:
    num_ports: int = 10
    num_core_ports: int = 8
    num_slices: int = 16
    num_sets: int = 2048

    @property
    def slice_bits(self):
        return (self.num_slices - 1).bit_length()

    @property
    def set_bits(self):
        return (self.num_sets - 1).bit_length()

    @property
    def lines_per_slice(self):
        return self.num_sets * WAYS

    def parameters(self):
        return {
            "NUM_PORTS": self.num_ports,
            "NUM_CORE_PORTS": self.num_core_ports,
            "NUM_SLICES": self.num_slices,
            "NUM_SETS": self.num_sets,
        }

    def is_io_port(self, port):
        return port >= self.num_core_ports

    def slice_of(self, addr):
        """Slice index of a byte address: XOR fold of PA[47:6]."""
        bits = self.slice_bits
        if bits == 0:
            return 0
        line = addr >> LINE_SHIFT
        index = 0
        while line:
            index ^= line & ((1 << bits) - 1)
            line >>= bits
        return index

    def set_of(self, addr):
        return (addr >> LINE_SHIFT) & (self.num_sets - 1)

    def tag_of(self, addr):
        return addr >> (LINE_SHIFT + self.set_bits)

    def line_address(self, slice_index, set_index, tag):
        """Inverse of the mapping, used by tests that aim at one set of one slice."""
        line = (tag << self.set_bits) | set_index
        addr = line << LINE_SHIFT
        assert self.slice_of(addr) == slice_index, "tag and set do not select that slice"
        return addr

    def lines_in_set(self, slice_index, set_index, count, first_tag=1):
        """The first `count` line addresses that fall in one set of one slice."""
        found = []
        tag = first_tag
        while len(found) < count:
            addr = ((tag << self.set_bits) | set_index) << LINE_SHIFT
            if addr >> ADDR_W:
                raise ValueError("address space exhausted")
            if self.slice_of(addr) == slice_index:
                found.append(addr)
            tag += 1
        return found

    def line_in_slice(self, slice_index, start=0):
        """The first line address at or above `start` that maps to a slice."""
        addr = start & ~(LINE_BYTES - 1)
        while self.slice_of(addr) != slice_index:
            addr += LINE_BYTES
        return addr


FULL = KnConfig(10, 8, 16, 2048)
LAYOUT = KnConfig(2, 1, 2, 256)
# Most top-level tests run on this one: every port kind, four slices and sets
# few enough that evictions come quickly.
SMALL = KnConfig(4, 3, 4, 64)
