// Reset-seen gate shared by the bound checkers (rtl/common/kn_chk_prologue.svh).
//
// Checks start at the first reset, not from the random initial state, so we
// keep a flag that starts low and is set by reset, and hold the checks off
// until it is set, while reset is asserted and while hold_i is high. The flag
// relies on its initial value, which is fine because no checker is ever
// synthesized.
//
// The flag is set at a clock edge inside reset, not at the reset edge. A
// checker inside a Verilator hierarchical block (kn_slice of the full-size
// model) can see a reset edge at time 0 from its ports settling, and then a
// clock edge with reset high, before the testbench has applied any reset.
module kn_chk_reset (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic hold_i,
    output logic check_off_o
);

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign check_off_o = !rst_ni || !reset_seen || hold_i;

endmodule
