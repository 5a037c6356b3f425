// Single-port RAM for the ASAP7 build.
//
// Arrays that kn_asap7_ram_pkg does not map to macros are flops, the others
// are tiled from the fakeram macro shape it chooses, in depth and in width, with
// the last row and column padded. Only the row of macros addressed is enabled,
// and a register of the row read last selects the read data. Timing at the
// ports matches the behavioral model.
module kn_ram_1rw #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             pwr_down_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic access_en;

  assign access_en = en_i && !pwr_down_i;

  if (!kn_asap7_ram_pkg::use_ram_macros(DEPTH, WIDTH)) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] array_q;
    logic [WIDTH-1:0] rdata_q;

    // Rows as registers with their own enables
    for (genvar row = 0; row < DEPTH; row++) begin : g_row
      always_ff @(posedge clk_i) begin
        if (access_en && we_i && (addr_i == AddrW'(row))) begin
          array_q[row] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (access_en && !we_i) begin
        rdata_q <= array_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam kn_asap7_ram_pkg::ram_shape_e Shape = kn_asap7_ram_pkg::best_ram_shape(DEPTH, WIDTH);
    localparam int unsigned MacroDepth = kn_asap7_ram_pkg::ram_depth(Shape);
    localparam int unsigned MacroWidth = kn_asap7_ram_pkg::ram_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedW = Columns * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row_index;
    logic [RowW-1:0] read_row_q;
    logic [PaddedW-1:0] wdata_padded;
    logic [Rows-1:0][PaddedW-1:0] row_rdata;
    // The padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split into macro row and word
    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row_index  = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row_index  = '0;
    end

    assign wdata_padded = PaddedW'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;

      assign row_ce = access_en && (row_index == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        kn_asap7_fakeram #(
            .SHAPE(Shape)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (row_ce),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_padded[column*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read row select
    always_ff @(posedge clk_i) begin
      if (access_en && !we_i) begin
        read_row_q <= row_index;
      end
    end

    assign rdata_padded = row_rdata[read_row_q];
    assign rdata_o = rdata_padded[WIDTH-1:0];
  end

endmodule
