"""The ASAP7 RAM wrapper maps its array as the reference rule says."""

import os

import cocotb

import ram_map_ref

KIND = os.environ["KN_KIND"]
DEPTH = int(os.environ["KN_DEPTH"])
WIDTH = int(os.environ["KN_WIDTH"])


def has_scope(handle, name):
    try:
        getattr(handle, name)
    except AttributeError:
        return False
    return True


@cocotb.test()
async def test_mapping(dut):
    """Flops or macros, and for macros the shape, rows and columns of the tiling."""
    expected = ram_map_ref.mapping(KIND, DEPTH, WIDTH)
    dut._log.info("%s %dx%d: expected %s", KIND, DEPTH, WIDTH, expected or "flops")
    if expected is None:
        assert has_scope(dut, "g_flops") and not has_scope(dut, "g_macros")
        return
    assert has_scope(dut, "g_macros") and not has_scope(dut, "g_flops")
    macro_depth, macro_width, rows, columns = expected
    shape = f"g_{macro_depth}x{macro_width}"
    row_blocks = dut.g_macros.g_row
    assert len(row_blocks) == rows, f"{len(row_blocks)} macro rows, expected {rows}"
    for row in range(rows):
        column_blocks = row_blocks[row].g_column
        assert len(column_blocks) == columns, f"row {row}: {len(column_blocks)} columns, expected {columns}"
        for column in range(columns):
            assert has_scope(column_blocks[column].u_macro, shape), f"macro {row},{column} is not {shape}"
