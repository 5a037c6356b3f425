// Bound checker of kn_tp_array: way-off register against the RAM gating
module kn_tp_array_chk
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [KN_WAYS-1:0] pwr_down_i,
    input logic [KN_WAYS-1:0] tag_pwr_down_q,
    input logic [KN_WAYS-1:0] way_busy_q,
    input logic [KN_WAYS-1:0] way_cold_q,
    input logic [KN_WAYS-1:0] way_off_q,
    input logic [KN_WAYS-1:0] tag_we
);

  `include "kn_chk_prologue.svh"

  // A way is off in every cycle in which its tag RAM is gated, walked or
  // still cold
  a_way_off_register :
  assert property (@(posedge clk_i) disable iff (check_off)
      way_off_q == (tag_pwr_down_q | way_busy_q | way_cold_q));

  // The tag RAMs take the power-down mask of the cycle before
  a_tag_gating_delayed :
  assert property (@(posedge clk_i) disable iff (check_off) $past(
      rst_ni
  ) |-> tag_pwr_down_q == $past(
      pwr_down_i
  ));

  a_no_write_to_gated_way :
  assert property (@(posedge clk_i) disable iff (check_off) (tag_we & tag_pwr_down_q) == '0);

endmodule
