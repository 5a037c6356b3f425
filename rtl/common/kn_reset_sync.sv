// Reset synchronizer: asynchronous assertion, synchronous deassertion.
module kn_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  if (STAGES < 2 || STAGES > 3) begin : g_stages_check
    $error("kn_reset_sync supports 2 or 3 stages");
  end

  // The last stage is a variable of its own, so the reset that leaves here
  // never feeds a flop's data input in this module, and lint reports any
  // synchronous use of it in the design.
  logic [STAGES-2:0] sync_q;
  logic rst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
      rst_q  <= 1'b0;
    end else begin
      sync_q <= (STAGES - 1)'({sync_q, 1'b1});
      rst_q  <= sync_q[STAGES-2];
    end
  end

  assign rst_no = rst_q;

endmodule
