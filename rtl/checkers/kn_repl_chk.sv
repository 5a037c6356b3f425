// Bound checker of kn_repl: victim legality and counter bounds
module kn_repl_chk
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input kn_tp_entry_t [  KN_WAYS-1:0] entry_t3_i,
    input logic         [KN_PART_W-1:0] part_t3_i,
    input logic         [  KN_WAYS-1:0] way_mask_t3_i,
    input logic         [  KN_WAYS-1:0] alloc_ways_i,
    input logic         [  KN_WAYS-1:0] pwr_down_i,
    input logic         [  KN_WAYS-1:0] pending_t3_i,
    input logic                         at_quota_t3_i,
    input logic                         alloc_t3_o,
    input logic                         evict_t3_o,
    input logic         [ KN_WAY_W-1:0] way_t3_o,

    input logic                                 occ_dec0_t4_i,
    input logic [KN_PART_W-1:0]                 occ_dec0_part_t4_i,
    input logic                                 stash_dec0_t4_i,
    input logic [KN_PART_W-1:0]                 stash_dec0_part_t4_i,
    input logic [ KN_PARTS-1:0][KN_QUOTA_W-1:0] occ_q,
    input logic [ KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_occ_q
);

  bit reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  logic check_off;
  kn_tp_entry_t victim;

  assign check_off = !rst_ni || !reset_seen;
  assign victim = entry_t3_i[way_t3_o];

  // An allocation takes a candidate: in the mask, allocatable, not pending,
  // and an own line at the quota
  a_victim_is_candidate :
  assert property (@(posedge clk_i) disable iff (check_off)
      alloc_t3_o |-> way_mask_t3_i[way_t3_o] && alloc_ways_i[way_t3_o] && !pending_t3_i[way_t3_o]
          && (!at_quota_t3_i || (victim.valid && (victim.part == part_t3_i))));

  // An eviction without allocation takes an own, powered, not pending line
  a_evict_own_line :
  assert property (@(posedge clk_i) disable iff (check_off)
      evict_t3_o |-> victim.valid && (victim.part == part_t3_i) && !pwr_down_i[way_t3_o]
          && !pending_t3_i[way_t3_o]);

  a_alloc_or_evict :
  assert property (@(posedge clk_i) disable iff (check_off) !(alloc_t3_o && evict_t3_o));

  // Counters never go below zero
  a_occupancy_no_underflow :
  assert property (@(posedge clk_i) disable iff (check_off)
      occ_dec0_t4_i |-> occ_q[occ_dec0_part_t4_i] != '0);

  a_stash_occupancy_no_underflow :
  assert property (@(posedge clk_i) disable iff (check_off)
      stash_dec0_t4_i |-> stash_occ_q[stash_dec0_part_t4_i] != '0);

endmodule
