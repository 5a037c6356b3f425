// ASAP7 macro shapes and the choice between flops and macros for a RAM wrapper.
//
// An array goes into macros when it has at least MacroMinBits bits and
// MacroMinDepth rows and some shape tiles it in no more area, halo included,
// than its bits would take as bare flops (DFFHQNx1, 0.2916 um^2, before the
// enable and read multiplexer that a flop array also needs). Among the shapes
// that qualify, the wrapper takes the least cost, counted as the macro area
// with its 2 um placement halo on every side plus a fixed allowance for each
// macro, because many small macros cost routing and placement effort that
// their area does not show.
//
// An array of more than FlopMaxBits bits goes into macros in any case, on the
// cheapest shape when none qualifies. In flops it would cost five to six cells
// and 0.75 um^2 per bit, over 20,000 cells, which is half of what one layout
// run can take. The shallow response RAMs of kn_dist_rsp are the example.
package kn_asap7_ram_pkg;

  // Mapping rule
  localparam longint unsigned MacroMinBits = 1024;
  localparam int unsigned MacroMinDepth = 32;
  localparam longint unsigned FlopMaxBits = 4096;
  // Areas in units of 0.0001 um^2
  localparam longint unsigned AreaScale = 10000;
  localparam longint unsigned FlopAreaScaled = 2916;
  localparam longint unsigned MacroAllowance = 500;

  // One-port fakeram7 macros
  typedef enum int unsigned {
    Ram64x21,
    Ram64x25,
    Ram64x28,
    Ram64x256,
    Ram128x64,
    Ram256x32,
    Ram256x34,
    Ram256x256,
    Ram2048x39,
    RamShapeCount
  } ram_shape_e;

  // One-read one-write fakeregfile macros
  typedef enum int unsigned {
    Regfile32x46,
    Regfile64x64,
    Regfile128x64,
    RegfileShapeCount
  } regfile_shape_e;

  function automatic int unsigned ram_depth(ram_shape_e shape);
    case (shape)
      Ram64x21, Ram64x25, Ram64x28, Ram64x256: return 64;
      Ram128x64: return 128;
      Ram256x32, Ram256x34, Ram256x256: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned ram_width(ram_shape_e shape);
    case (shape)
      Ram64x21: return 21;
      Ram64x25: return 25;
      Ram64x28: return 28;
      Ram64x256, Ram256x256: return 256;
      Ram128x64: return 64;
      Ram256x32: return 32;
      Ram256x34: return 34;
      default: return 39;
    endcase
  endfunction

  // Halo area in um^2, (width + 4) * (height + 4) from the LEF sizes
  function automatic longint unsigned ram_halo_area(ram_shape_e shape);
    case (shape)
      Ram64x21: return 145;
      Ram64x25: return 171;
      Ram64x28: return 186;
      Ram64x256: return 1892;
      Ram128x64: return 530;
      Ram256x32: return 569;
      Ram256x34: return 595;
      Ram256x256: return 3278;
      default: return 4151;
    endcase
  endfunction

  function automatic int unsigned regfile_depth(regfile_shape_e shape);
    case (shape)
      Regfile32x46: return 32;
      Regfile64x64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned regfile_width(regfile_shape_e shape);
    case (shape)
      Regfile32x46: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned regfile_halo_area(regfile_shape_e shape);
    case (shape)
      Regfile32x46: return 210;
      Regfile64x64: return 396;
      default: return 465;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned depth, int unsigned width,
                                             int unsigned macro_depth, int unsigned macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Tiled macro area against the array in flops
  function automatic bit tiling_smaller_than_flops(
      int unsigned depth, int unsigned width, int unsigned macro_depth, int unsigned macro_width,
      longint unsigned halo_area);
    longint unsigned flop_area = longint'(depth) * longint'(width) * FlopAreaScaled;
    longint unsigned macro_area = longint'(tile_count(
        depth, width, macro_depth, macro_width
    )) * halo_area * AreaScale;
    return macro_area <= flop_area;
  endfunction

  function automatic bit array_size_allows_macros(int unsigned depth, int unsigned width);
    return (longint'(depth) * longint'(width) >= MacroMinBits) && (depth >= MacroMinDepth);
  endfunction

  function automatic bit ram_shape_qualifies(ram_shape_e shape, int unsigned depth,
                                             int unsigned width);
    return tiling_smaller_than_flops(depth, width, ram_depth(shape), ram_width(shape),
                                     ram_halo_area(shape));
  endfunction

  function automatic bit regfile_shape_qualifies(regfile_shape_e shape, int unsigned depth,
                                                 int unsigned width);
    return tiling_smaller_than_flops(depth, width, regfile_depth(shape), regfile_width(shape),
                                     regfile_halo_area(shape));
  endfunction

  function automatic bit any_ram_shape_qualifies(int unsigned depth, int unsigned width);
    bit found = 1'b0;
    for (int shape_index = 0; shape_index < int'(RamShapeCount); shape_index++) begin
      if (ram_shape_qualifies(ram_shape_e'(shape_index), depth, width)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic bit any_regfile_shape_qualifies(int unsigned depth, int unsigned width);
    bit found = 1'b0;
    for (int shape_index = 0; shape_index < int'(RegfileShapeCount); shape_index++) begin
      if (regfile_shape_qualifies(regfile_shape_e'(shape_index), depth, width)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic bit array_too_large_for_flops(int unsigned depth, int unsigned width);
    return longint'(depth) * longint'(width) > FlopMaxBits;
  endfunction

  function automatic bit use_ram_macros(int unsigned depth, int unsigned width);
    return (any_ram_shape_qualifies(depth, width) && array_size_allows_macros(depth, width)) ||
        array_too_large_for_flops(depth, width);
  endfunction

  function automatic bit use_regfile_macros(int unsigned depth, int unsigned width);
    return (any_regfile_shape_qualifies(depth, width) && array_size_allows_macros(depth, width)) ||
        array_too_large_for_flops(depth, width);
  endfunction

  // Cheapest qualifying shape, or the cheapest of all when none qualifies
  function automatic ram_shape_e best_ram_shape(int unsigned depth, int unsigned width);
    ram_shape_e best = Ram2048x39;
    longint unsigned best_cost = '1;
    bit qualifying_only = any_ram_shape_qualifies(depth, width);
    for (int shape_index = 0; shape_index < int'(RamShapeCount); shape_index++) begin
      ram_shape_e shape = ram_shape_e'(shape_index);
      longint unsigned cost = 64'(tile_count(
          depth, width, ram_depth(shape), ram_width(shape)
      )) * (ram_halo_area(
          shape
      ) + MacroAllowance);
      if ((!qualifying_only || ram_shape_qualifies(shape, depth, width)) && cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic regfile_shape_e best_regfile_shape(int unsigned depth, int unsigned width);
    regfile_shape_e best = Regfile128x64;
    longint unsigned best_cost = '1;
    bit qualifying_only = any_regfile_shape_qualifies(depth, width);
    for (int shape_index = 0; shape_index < int'(RegfileShapeCount); shape_index++) begin
      regfile_shape_e shape = regfile_shape_e'(shape_index);
      longint unsigned cost = 64'(tile_count(
          depth, width, regfile_depth(shape), regfile_width(shape)
      )) * (regfile_halo_area(
          shape
      ) + MacroAllowance);
      if ((!qualifying_only || regfile_shape_qualifies(
              shape, depth, width
          )) && cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
