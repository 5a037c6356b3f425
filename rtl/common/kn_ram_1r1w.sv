// Two-port RAM with one write and one read port, behavioral model for simulation.
//
// A read (re_i) returns the row on rdata_o in the next cycle and rdata_o holds
// it until the next read. A read of the row written in the same cycle returns
// the old contents. With pwr_down_i high both ports are ignored and rdata_o is
// undefined. The array is not reset.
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

  logic [WIDTH-1:0] array_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i && !pwr_down_i) begin
      array_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pwr_down_i) begin
      rdata_q <= 'x;
    end else if (re_i) begin
      rdata_q <= array_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
