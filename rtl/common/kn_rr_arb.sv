// Round-robin arbiter with a combinational one-hot grant.
//
// The grant goes to the first requester at or above the priority pointer,
// wrapping around to the lowest index. The pointer moves to the requester after
// the granted one only in a cycle where accept_i is high, so a grant that is
// not taken is offered again and the order stays fair.
module kn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         accept_i
);

  // Thermometer mask of the requesters at or above the pointer
  logic [N-1:0] priority_mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic [N-1:0] next_mask;
  logic update_en;

  assign masked_req = req_i & priority_mask_q;

  // Lowest set bit of each request vector
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt = req_i & ~(req_i - 1'b1);

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // Requesters above the granted one
  assign next_mask = N'(~(({1'b0, gnt_o} << 1) - 1'b1));
  assign update_en = accept_i && (gnt_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else if (update_en) begin
      priority_mask_q <= (next_mask == '0) ? '1 : next_mask;
    end
  end

endmodule
