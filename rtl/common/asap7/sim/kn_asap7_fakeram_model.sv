// Behavioral model of an ASAP7 one-port fakeram macro.
//
// The platform ships no simulation model, so we model what the wrappers rely
// on: a read returns the row one cycle later, a write stores the full row and
// leaves rd_out unknown, and rd_out holds while ce_in is low.
module kn_asap7_fakeram_model #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] array_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      array_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 'x : array_q[addr_in];
    end
  end

endmodule
