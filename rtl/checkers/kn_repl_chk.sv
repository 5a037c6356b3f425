// Bound checker of kn_repl: victim legality, counter bounds, stash quota of
// every partition and the hit and miss counts read by the monitors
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

    input logic                                  part_wr_i,
    input logic [ KN_PART_W-1:0]                 part_wr_idx_i,
    input logic [KN_QUOTA_W-1:0]                 part_wr_stash_quota_i,
    input logic                                  occ_dec0_t4_i,
    input logic [ KN_PART_W-1:0]                 occ_dec0_part_t4_i,
    input logic                                  stash_dec0_t4_i,
    input logic [ KN_PART_W-1:0]                 stash_dec0_part_t4_i,
    input logic [  KN_PARTS-1:0][KN_QUOTA_W-1:0] occ_q,
    input logic [  KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_occ_q,

    input logic                         hit_t4_i,
    input logic                         miss_t4_i,
    input logic         [KN_PART_W-1:0] count_part_t4_i,
    input logic                         count_init_q,
    input logic                         stat_req_i,
    input kn_stat_req_t                 stat_req_info_i,
    input logic                         stat_valid_o,
    input logic         [         63:0] stat_data_o
);

  kn_tp_entry_t victim;

  `include "kn_chk_prologue.svh"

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

  // Stash quotas as written, and as they stood a cycle earlier, when the
  // operation now in T4 was decided in T3
  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_quota;
  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_quota_t3;
  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_occ_last;
  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_quota_last;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_quota <= '0;
      stash_quota_t3 <= '0;
      stash_occ_last <= '0;
      stash_quota_last <= '0;
    end else begin
      if (part_wr_i) stash_quota[part_wr_idx_i] <= part_wr_stash_quota_i;
      stash_quota_t3   <= stash_quota;
      stash_occ_last   <= stash_occ_q;
      stash_quota_last <= stash_quota_t3;
    end
  end

  // The stash occupancy of any partition rises only from below the stash
  // quota that its T3 decision saw, whichever partition stashed. A lowered
  // quota can leave the occupancy above it, but never raises it further.
  for (genvar part = 0; part < KN_PARTS; part++) begin : g_stash
    a_stash_within_quota :
    assert property (@(posedge clk_i) disable iff (check_off)
        stash_occ_q[part] > stash_occ_last[part] |-> stash_occ_last[part] < stash_quota_last[part])
    else
      $error(
          "stash occupancy of partition %0d rose from %0d with stash quota %0d",
          part,
          stash_occ_last[part],
          stash_quota_last[part]
      );
  end

  // Hit and miss counts against counters of the checker's own
  longint unsigned hits_model[KN_PARTS];
  longint unsigned misses_model[KN_PARTS];
  longint unsigned stat_expect_q;
  logic stat_count_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int part = 0; part < KN_PARTS; part++) begin
        hits_model[part]   <= 0;
        misses_model[part] <= 0;
      end
      stat_count_q <= 1'b0;
    end else begin
      if (hit_t4_i) hits_model[count_part_t4_i] <= hits_model[count_part_t4_i] + 1;
      if (miss_t4_i) misses_model[count_part_t4_i] <= misses_model[count_part_t4_i] + 1;
      stat_count_q <= stat_req_i && (stat_req_info_i.kind inside {KN_STAT_HITS, KN_STAT_MISSES});
      stat_expect_q <= (stat_req_info_i.kind == KN_STAT_HITS) ?
          hits_model[stat_req_info_i.part] : misses_model[stat_req_info_i.part];
    end
  end

  a_count_matches_model :
  assert property (@(posedge clk_i) disable iff (check_off)
      stat_valid_o && stat_count_q |-> stat_data_o == 64'(stat_expect_q[KN_TP_STAT_W-1:0]))
  else $error("hit or miss count %0d, expected %0d", stat_data_o, stat_expect_q);

  // The count RAM is cleared before the first update and monitor read
  a_no_count_during_init :
  assert property (@(posedge clk_i) disable iff (check_off)
      count_init_q |-> !hit_t4_i && !miss_t4_i && !stat_req_i);

endmodule
