// Single-port RAM, behavioral model for simulation.
//
// A read (en_i with we_i low) returns the row on rdata_o in the next cycle,
// and rdata_o holds it through idle cycles. A write stores the full row and
// leaves rdata_o undefined, as does any cycle with pwr_down_i high, during
// which accesses are ignored. The array is not reset.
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

  logic [WIDTH-1:0] array_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;
  logic access_en;

  assign access_en = en_i && !pwr_down_i;

  always_ff @(posedge clk_i) begin
    if (access_en && we_i) begin
      array_q[addr_i] <= wdata_i;
    end
  end

  // Read data is unknown after a write and in power-down
  always_ff @(posedge clk_i) begin
    if (pwr_down_i || (access_en && we_i)) begin
      rdata_q <= 'x;
    end else if (access_en) begin
      rdata_q <= array_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
