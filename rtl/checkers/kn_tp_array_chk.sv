// Bound checker of kn_tp_array: way-off register against the RAM gating,
// and the copy of the counted fields against the entry it sits beside
module kn_tp_array_chk
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [KN_WAYS-1:0] pwr_down_i,
    input logic [KN_WAYS-1:0] tag_pwr_down_q,
    input logic [KN_WAYS-1:0] way_busy_q,
    input logic [KN_WAYS-1:0] way_cold_q,
    input logic [KN_WAYS-1:0] way_off_q,
    input logic [KN_WAYS-1:0] tag_we,

    // T1 reads
    input logic                       pick_i,
    input logic         [KN_WAYS-1:0] off_t1,
    input kn_tp_entry_t [KN_WAYS-1:0] ram_entry_t1,
    input kn_tp_copy_t  [KN_WAYS-1:0] ram_copy_t1,
    input logic         [KN_WAYS-1:0] ram_ce_t1,
    input logic         [KN_WAYS-1:0] ram_ue_t1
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

  // A way read without an error in either codeword holds a copy equal to
  // its entry's valid, stash and partition
  logic read_t1_q;
  logic copy_mismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_t1_q <= 1'b0;
    end else begin
      read_t1_q <= pick_i;
    end
  end

  always_comb begin
    copy_mismatch = 1'b0;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (read_t1_q && !off_t1[way] && !ram_ce_t1[way] && !ram_ue_t1[way]
          && (ram_copy_t1[way] != {ram_entry_t1[way].part, ram_entry_t1[way].stash,
                                   ram_entry_t1[way].valid})) begin
        copy_mismatch = 1'b1;
      end
    end
  end

  a_copy_matches_entry :
  assert property (@(posedge clk_i) disable iff (check_off) !copy_mismatch);

endmodule
