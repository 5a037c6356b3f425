// Handshake rules of a valid/ready channel.
module kn_valid_ready_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] payload_i
);

  // Checks start at the first reset, not from the random initial state. The
  // checker is never synthesized, so it may rely on this initial value.
  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic check_off;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign check_off = !rst_ni || !reset_seen;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (check_off); a_valid_known :
  assert property (!$isunknown(valid_i))
  else $error("valid is unknown");

  a_valid_held :
  assert property (valid_i && !ready_i |=> valid_i)
  else $error("valid dropped before ready");

  a_payload_stable :
  assert property (valid_i && !ready_i |=> $stable(payload_i))
  else $error("payload changed while valid and not ready");

endmodule
