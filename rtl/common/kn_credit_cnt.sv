// Sender-side credit counter of a credited link.
//
// The counter starts at DEPTH after reset, drops by one for every take_i and
// rises by one for every return_i, and a take and a return in one cycle cancel.
// A take with no credit or a return with every credit already home is ignored
// here and flagged by the bound checker.
module kn_credit_cnt #(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              take_i,
    input  logic              return_i,
    output logic              avail_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);

  logic [CountW-1:0] count_q;
  logic take_en;
  logic return_en;

  assign take_en   = take_i && (count_q != '0);
  assign return_en = return_i && (count_q != FullCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= FullCount;
    end else if (take_en != return_en) begin
      count_q <= take_en ? count_q - 1'b1 : count_q + 1'b1;
    end
  end

  assign avail_o = (count_q != '0);
  assign count_o = count_q;

endmodule
