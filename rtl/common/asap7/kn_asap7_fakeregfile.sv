// One ASAP7 fakeregfile macro of the given shape, written without a mask.
module kn_asap7_fakeregfile #(
    parameter kn_asap7_ram_pkg::regfile_shape_e SHAPE = kn_asap7_ram_pkg::Regfile128x64,
    localparam int unsigned Depth = kn_asap7_ram_pkg::regfile_depth(SHAPE),
    localparam int unsigned Width = kn_asap7_ram_pkg::regfile_width(SHAPE),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  case (SHAPE)
    kn_asap7_ram_pkg::Regfile32x46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1)
      );
    end
    kn_asap7_ram_pkg::Regfile64x64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1)
      );
    end
    kn_asap7_ram_pkg::Regfile128x64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1)
      );
    end
    default:
    begin : g_unknown_shape
      $error("kn_asap7_fakeregfile: no macro for this shape");
    end
  endcase

endmodule
