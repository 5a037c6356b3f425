// Replacement and partition accounting. It holds the partition table RAM,
// the per-partition occupancy, stash occupancy, hit and miss counters, the
// T2 quota compare, and the T3 victim choice over the candidate ways with
// 2-bit RRIP and the quota rules (own lines only at the quota, eviction of an
// own line without allocation above it or when the mask has moved away).
module kn_repl
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Partition table: write port (register block or initialization), read
    // in cycle P with data in T1
    input  logic                        part_wr_i,
    input  logic        [KN_PART_W-1:0] part_wr_idx_i,
    input  kn_tp_part_t                 part_wr_row_i,
    input  logic                        part_rd_i,
    input  logic        [KN_PART_W-1:0] part_rd_idx_i,
    output kn_tp_part_t                 part_rd_row_t1_o,

    // Quota compare in T2. The pending counts are the allocations of the
    // partition then in T3 and T4, counted as made.
    input  logic [ KN_PART_W-1:0] part_t2_i,
    input  logic [KN_QUOTA_W-1:0] quota_t2_i,
    input  logic [KN_QUOTA_W-1:0] stash_quota_t2_i,
    input  logic [           1:0] pend_alloc_t2_i,
    input  logic [           1:0] pend_stash_t2_i,
    output logic                  at_quota_t2_o,
    output logic                  above_quota_t2_o,
    output logic                  stash_over_t2_o,

    // Victim choice in T3
    input  kn_tp_entry_t [     KN_WAYS-1:0] entry_t3_i,
    input  logic         [KN_TP_RRIP_W-1:0] rrip_t3_i,
    input  logic         [   KN_PART_W-1:0] part_t3_i,
    input  logic         [     KN_WAYS-1:0] way_mask_t3_i,
    input  logic         [     KN_WAYS-1:0] alloc_ways_i,
    input  logic         [     KN_WAYS-1:0] pwr_down_i,
    input  logic         [     KN_WAYS-1:0] pending_t3_i,
    input  logic                            at_quota_t3_i,
    input  logic                            above_quota_t3_i,
    input  logic                            need_clean_t3_i,
    input  logic         [   KN_RRPV_W-1:0] insert_rrpv_t3_i,
    output logic                            alloc_t3_o,
    output logic                            evict_t3_o,
    output logic         [    KN_WAY_W-1:0] way_t3_o,
    output logic         [KN_TP_RRIP_W-1:0] rrip_t3_o,

    // Counter updates in T4
    input logic                 occ_inc_t4_i,
    input logic [KN_PART_W-1:0] occ_inc_part_t4_i,
    input logic                 occ_dec0_t4_i,
    input logic [KN_PART_W-1:0] occ_dec0_part_t4_i,
    input logic                 occ_dec1_t4_i,
    input logic [KN_PART_W-1:0] occ_dec1_part_t4_i,
    input logic                 stash_inc_t4_i,
    input logic [KN_PART_W-1:0] stash_inc_part_t4_i,
    input logic                 stash_dec0_t4_i,
    input logic [KN_PART_W-1:0] stash_dec0_part_t4_i,
    input logic                 stash_dec1_t4_i,
    input logic [KN_PART_W-1:0] stash_dec1_part_t4_i,
    input logic                 hit_t4_i,
    input logic                 miss_t4_i,
    input logic [KN_PART_W-1:0] count_part_t4_i,

    // Monitors
    input  logic                stat_req_i,
    input  kn_stat_req_t        stat_req_info_i,
    output logic                stat_valid_o,
    output logic         [63:0] stat_data_o
);

  localparam logic [KN_RRPV_W-1:0] RrpvMax = '1;

  // Partition table
  kn_ram_1r1w #(
      .DEPTH(KN_PARTS),
      .WIDTH($bits(kn_tp_part_t))
  ) u_part_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (part_wr_i),
      .waddr_i   (part_wr_idx_i),
      .wdata_i   (part_wr_row_i),
      .re_i      (part_rd_i),
      .raddr_i   (part_rd_idx_i),
      .rdata_o   (part_rd_row_t1_o)
  );

  // Counters
  logic [KN_PARTS-1:0][  KN_QUOTA_W-1:0] occ_q;
  logic [KN_PARTS-1:0][  KN_QUOTA_W-1:0] stash_occ_q;
  logic [KN_PARTS-1:0][KN_TP_STAT_W-1:0] hits_q;
  logic [KN_PARTS-1:0][KN_TP_STAT_W-1:0] misses_q;

  for (genvar part = 0; part < KN_PARTS; part++) begin : g_part
    logic [1:0] occ_up;
    logic [1:0] occ_down;
    logic [1:0] stash_up;
    logic [1:0] stash_down;
    logic hit_up;
    logic miss_up;

    assign occ_up = {1'b0, occ_inc_t4_i && (occ_inc_part_t4_i == part)};
    assign occ_down = 2'(occ_dec0_t4_i && (occ_dec0_part_t4_i == part))
        + 2'(occ_dec1_t4_i && (occ_dec1_part_t4_i == part));
    assign stash_up = {1'b0, stash_inc_t4_i && (stash_inc_part_t4_i == part)};
    assign stash_down = 2'(stash_dec0_t4_i && (stash_dec0_part_t4_i == part))
        + 2'(stash_dec1_t4_i && (stash_dec1_part_t4_i == part));
    assign hit_up = hit_t4_i && (count_part_t4_i == part);
    assign miss_up = miss_t4_i && (count_part_t4_i == part);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_q[part] <= '0;
      end else if (occ_up != occ_down) begin
        occ_q[part] <= occ_q[part] + KN_QUOTA_W'(occ_up) - KN_QUOTA_W'(occ_down);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stash_occ_q[part] <= '0;
      end else if (stash_up != stash_down) begin
        stash_occ_q[part] <= stash_occ_q[part] + KN_QUOTA_W'(stash_up) - KN_QUOTA_W'(stash_down);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hits_q[part] <= '0;
      end else if (hit_up) begin
        hits_q[part] <= hits_q[part] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        misses_q[part] <= '0;
      end else if (miss_up) begin
        misses_q[part] <= misses_q[part] + 1'b1;
      end
    end
  end

  // Quota compare
  logic [KN_QUOTA_W:0] occ_counted;
  logic [KN_QUOTA_W:0] stash_counted;

  assign occ_counted = {1'b0, occ_q[part_t2_i]} + (KN_QUOTA_W + 1)'(pend_alloc_t2_i);
  assign stash_counted = {1'b0, stash_occ_q[part_t2_i]} + (KN_QUOTA_W + 1)'(pend_stash_t2_i);
  assign at_quota_t2_o = occ_counted >= {1'b0, quota_t2_i};
  assign above_quota_t2_o = occ_q[part_t2_i] > quota_t2_i;
  assign stash_over_t2_o = stash_counted >= {1'b0, stash_quota_t2_i};

  // Victim choice
  logic [KN_WAYS-1:0] valid;
  logic [KN_WAYS-1:0] dirty;
  logic [KN_WAYS-1:0] own;
  logic [KN_WAYS-1:0] candidates;
  logic [KN_WAYS-1:0] own_evictable;
  logic [KN_WAYS-1:0] invalid_candidates;
  logic [KN_WAYS-1:0] max_candidates;
  logic [KN_WAYS-1:0] evict_choice;
  logic [KN_WAYS-1:0][KN_RRPV_W-1:0] rrpv;
  logic [KN_RRPV_W-1:0] rrpv_max;
  logic [KN_RRPV_W-1:0] rrpv_age;
  logic [KN_WAY_W-1:0] alloc_way;
  logic [KN_WAY_W-1:0] evict_way;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      valid[way] = entry_t3_i[way].valid;
      dirty[way] = entry_t3_i[way].dirty;
      own[way]   = entry_t3_i[way].valid && (entry_t3_i[way].part == part_t3_i);
      rrpv[way]  = rrip_t3_i[way*KN_RRPV_W+:KN_RRPV_W];
    end
  end

  // Candidates: at the quota only own lines
  assign candidates = way_mask_t3_i & alloc_ways_i & ~pending_t3_i & (at_quota_t3_i ? own : '1);
  assign own_evictable = own & ~pwr_down_i & ~pending_t3_i & ~(need_clean_t3_i ? dirty : '0);
  assign invalid_candidates = candidates & ~valid;

  always_comb begin
    rrpv_max = '0;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (candidates[way] && (rrpv[way] > rrpv_max)) begin
        rrpv_max = rrpv[way];
      end
    end
  end

  assign rrpv_age = RrpvMax - rrpv_max;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      max_candidates[way] = candidates[way] && (rrpv[way] == rrpv_max);
    end
  end

  // Own line outside the mask first
  assign evict_choice = ((own_evictable & ~way_mask_t3_i) != '0)
      ? (own_evictable & ~way_mask_t3_i) : own_evictable;

  always_comb begin
    alloc_way = '0;
    for (int way = KN_WAYS - 1; way >= 0; way--) begin
      if ((invalid_candidates != '0) ? invalid_candidates[way] : max_candidates[way]) begin
        alloc_way = KN_WAY_W'(way);
      end
    end
  end

  always_comb begin
    evict_way = '0;
    for (int way = KN_WAYS - 1; way >= 0; way--) begin
      if (evict_choice[way]) begin
        evict_way = KN_WAY_W'(way);
      end
    end
  end

  // Above the quota, or at it with no own candidate, an own line is evicted
  // instead of allocating
  always_comb begin
    alloc_t3_o = 1'b0;
    evict_t3_o = 1'b0;
    way_t3_o   = alloc_way;
    if (above_quota_t3_i || (at_quota_t3_i && (candidates == '0))) begin
      evict_t3_o = own_evictable != '0;
      way_t3_o   = evict_way;
    end else begin
      alloc_t3_o = candidates != '0;
    end
  end

  // Aging of the candidates, then the insertion value
  always_comb begin
    rrip_t3_o = rrip_t3_i;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (candidates[way] && (invalid_candidates == '0)) begin
        rrip_t3_o[way*KN_RRPV_W+:KN_RRPV_W] = rrpv[way] + rrpv_age;
      end
    end
    rrip_t3_o[alloc_way*KN_RRPV_W+:KN_RRPV_W] = insert_rrpv_t3_i;
  end

  // Monitor reads, answered the next cycle
  logic stat_valid_q;
  logic [63:0] stat_data_q;
  logic [63:0] stat_data;

  always_comb begin
    stat_data = '0;
    unique case (stat_req_info_i.kind)
      KN_STAT_OCC: stat_data = 64'(occ_q[stat_req_info_i.part]);
      KN_STAT_STASH_OCC: stat_data = 64'(stash_occ_q[stat_req_info_i.part]);
      KN_STAT_HITS: stat_data = 64'(hits_q[stat_req_info_i.part]);
      KN_STAT_MISSES: stat_data = 64'(misses_q[stat_req_info_i.part]);
      default: stat_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
    end else begin
      stat_valid_q <= stat_req_i && (stat_req_info_i.kind inside {KN_STAT_OCC, KN_STAT_STASH_OCC,
          KN_STAT_HITS, KN_STAT_MISSES});
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_req_i) begin
      stat_data_q <= stat_data;
    end
  end

  assign stat_valid_o = stat_valid_q;
  assign stat_data_o  = stat_data_q;

endmodule
