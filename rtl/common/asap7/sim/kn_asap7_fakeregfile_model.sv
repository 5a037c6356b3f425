// Behavioral model of an ASAP7 one-read one-write fakeregfile macro.
//
// A read returns the row one cycle later and holds it while ren_in is low. A
// read of the row written at the same clock edge returns the old contents.
module kn_asap7_fakeregfile_model #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] array_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      array_q[waddr_in] <= (wdata_in & wmask_in) | (array_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= array_q[raddr_in];
    end
  end

endmodule
