// Two-port RAM with one write and one read port for the ASAP7 build.
//
// Arrays that kn_asap7_ram_pkg does not map to macros are flops, the others
// are tiled from the fakeregfile macro shape it chooses, in depth and in width,
// with the last row and column padded and the write mask tied high. A register
// of the row read last selects the read data. As in the behavioral model, a
// read of the row written in the same cycle returns the old contents.
module kn_ram_1r1w #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             pwr_down_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic write_en;
  logic read_en;

  assign write_en = we_i && !pwr_down_i;
  assign read_en  = re_i && !pwr_down_i;

  if (!kn_asap7_ram_pkg::use_regfile_macros(DEPTH, WIDTH)) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] array_q;
    logic [WIDTH-1:0] rdata_q;

    // Rows as registers with their own enables
    for (genvar row = 0; row < DEPTH; row++) begin : g_row
      always_ff @(posedge clk_i) begin
        if (write_en && (waddr_i == AddrW'(row))) begin
          array_q[row] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_en) begin
        rdata_q <= array_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam kn_asap7_ram_pkg::regfile_shape_e Shape = kn_asap7_ram_pkg::best_regfile_shape(
        DEPTH, WIDTH
    );
    localparam int unsigned MacroDepth = kn_asap7_ram_pkg::regfile_depth(Shape);
    localparam int unsigned MacroWidth = kn_asap7_ram_pkg::regfile_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedW = Columns * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [PaddedW-1:0] wdata_padded;
    logic [Rows-1:0][PaddedW-1:0] row_rdata;
    // The padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Addresses split into macro row and word
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign write_row   = RowW'(waddr_i[AddrW-1:MacroAddrW]);
      assign read_row    = RowW'(raddr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    assign wdata_padded = PaddedW'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = write_en && (write_row == RowW'(row));
      assign row_re = read_en && (read_row == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        kn_asap7_fakeregfile #(
            .SHAPE(Shape)
        ) u_macro (
            .clk_i  (clk_i),
            .we_i   (row_we),
            .waddr_i(macro_waddr),
            .wdata_i(wdata_padded[column*MacroWidth+:MacroWidth]),
            .re_i   (row_re),
            .raddr_i(macro_raddr),
            .rdata_o(row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (read_en) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_padded = row_rdata[read_row_q];
    assign rdata_o = rdata_padded[WIDTH-1:0];
  end

endmodule
