// One ASAP7 fakeram macro of the given shape.
module kn_asap7_fakeram #(
    parameter kn_asap7_ram_pkg::ram_shape_e SHAPE = kn_asap7_ram_pkg::Ram2048x39,
    localparam int unsigned Depth = kn_asap7_ram_pkg::ram_depth(SHAPE),
    localparam int unsigned Width = kn_asap7_ram_pkg::ram_width(SHAPE),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  case (SHAPE)
    kn_asap7_ram_pkg::Ram64x21: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram64x25: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram64x28: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram64x256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram128x64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram256x32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram256x34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram256x256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    kn_asap7_ram_pkg::Ram2048x39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_unknown_shape
      $error("kn_asap7_fakeram: no macro for this shape");
    end
  endcase

endmodule
