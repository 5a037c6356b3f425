"""Reference of the ASAP7 RAM mapping rule in *Synthesis and layout*, section "RAM mapping".

Macro sizes are the platform's LEF sizes in um. An array goes into macros when
it has at least 1,024 bits and 32 rows and a shape tiles it in no more area,
with a 2 um halo around each macro, than its bits take as 0.2916 um2 flops; of
those shapes the one with the least halo area plus 500 per macro is taken. An
array of more than 4,096 bits goes into macros in any case, on the cheapest
shape of all when none qualifies.
"""

import math

MIN_BITS = 1024
MIN_DEPTH = 32
MAX_FLOP_BITS = 4096
ALLOWANCE = 500
FLOP_AREA_E4 = 2916
HALO_UM = 2

# (depth, width, LEF width, LEF height), in the platform's order
FAKERAM = [
    (64, 21, 5.510, 11.200),
    (64, 25, 13.110, 6.000),
    (64, 28, 14.630, 6.000),
    (64, 256, 33.250, 46.800),
    (128, 64, 16.720, 21.600),
    (256, 32, 8.360, 42.000),
    (256, 34, 8.930, 42.000),
    (256, 256, 33.250, 84.000),
    (2048, 39, 20.330, 166.600),
]
FAKEREGFILE = [
    (32, 46, 6.080, 16.800),
    (64, 64, 8.360, 28.000),
    (128, 64, 8.360, 33.600),
]


def mapping(kind, depth, width):
    """None for flops, else (macro depth, macro width, rows, columns)."""
    qualifying = []
    every = []
    for macro_depth, macro_width, size_x, size_y in FAKEREGFILE if kind == "1r1w" else FAKERAM:
        rows = math.ceil(depth / macro_depth)
        columns = math.ceil(width / macro_width)
        halo_area = math.floor((size_x + 2 * HALO_UM) * (size_y + 2 * HALO_UM) + 0.5)
        cost = rows * columns * (halo_area + ALLOWANCE)
        tiling = (cost, (macro_depth, macro_width, rows, columns))
        every.append(tiling)
        if rows * columns * halo_area * 10000 <= depth * width * FLOP_AREA_E4:
            qualifying.append(tiling)
    bits = depth * width
    if bits > MAX_FLOP_BITS:
        return min(qualifying or every, key=lambda tiling: tiling[0])[1]
    if bits < MIN_BITS or depth < MIN_DEPTH or not qualifying:
        return None
    return min(qualifying, key=lambda tiling: tiling[0])[1]
