// Replacement and partition accounting. It holds the partition table RAM,
// the per-partition counters and stash quotas, the T2 quota compare, the T3
// stash quota flag of every partition, and the T3 victim choice over the
// candidate ways with 2-bit RRIP and the quota rules (own lines only at the
// quota, eviction of an own line without allocation above it or when the mask
// has moved away). Hit and miss counts live in a RAM updated by a
// read-modify-write behind T4; occupancy and stash occupancy stay in flops
// because three partitions can change in one cycle.
module kn_repl
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Partition table: write port (register block or initialization), read
    // in cycle P with data in T1
    input  logic                         part_wr_i,
    input  logic        [ KN_PART_W-1:0] part_wr_idx_i,
    input  kn_tp_part_t                  part_wr_row_i,
    input  logic        [KN_QUOTA_W-1:0] part_wr_stash_quota_i,
    input  logic                         part_rd_i,
    input  logic        [ KN_PART_W-1:0] part_rd_idx_i,
    output kn_tp_part_t                  part_rd_row_t1_o,

    // Quota compare in T2, for the partition picked two cycles earlier. The
    // pending counts are the increments of the partition then in T3 and T4,
    // counted as made, for each outcome of the operation in T3 (index 1: it
    // increments). T3 picks one by that operation's own commit record.
    input  logic [KN_QUOTA_W-1:0]      quota_t2_i,
    input  logic [           1:0][1:0] pend_alloc_t2_i,
    output logic [           1:0]      at_quota_t2_o,
    output logic                       above_quota_t2_o,

    // Victim choice in T3. The entries and RRPVs come as looked up in T2,
    // and we apply the tag and RRIP writes of the operation in T4 here, so
    // that the choice starts from registers of the parent.
    input  kn_tp_entry_t [     KN_WAYS-1:0] entry_t3_i,
    input  kn_tp_entry_t [     KN_WAYS-1:0] entry_t4_i,
    input  logic         [     KN_WAYS-1:0] tag_we_t4_i,
    input  logic         [     KN_WAYS-1:0] way_off_t3_i,
    input  logic         [KN_TP_RRIP_W-1:0] rrip_t3_i,
    input  logic                            rrip_we_t4_i,
    input  logic         [KN_TP_RRIP_W-1:0] rrip_t4_i,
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

    // Stash quota of every partition in T3, reached once the commit now in
    // T4 is counted
    output logic [KN_PARTS-1:0] stash_full_t3_o,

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
  localparam int unsigned RrpvValues = 2 ** KN_RRPV_W;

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
  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] occ_q;
  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_occ_q;

  // Stash quotas. A stash hit is charged to the partition of its line, which
  // can be any of the 64, so every stash quota is kept in flops beside its
  // counter instead of in the partition RAM.
  localparam int unsigned RoomW = KN_QUOTA_W + 1;

  logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_quota_q;

  for (genvar part = 0; part < KN_PARTS; part++) begin : g_part
    logic [1:0] occ_up;
    logic [1:0] occ_down;
    logic [1:0] occ_step;
    logic [1:0] stash_up;
    logic [1:0] stash_down;
    logic [1:0] stash_step;
    logic [RoomW-1:0] room;
    logic room_negative;
    logic room_low;
    logic room_minus_one;

    assign occ_up = {1'b0, occ_inc_t4_i && (occ_inc_part_t4_i == part)};
    assign occ_down = 2'(occ_dec0_t4_i && (occ_dec0_part_t4_i == part))
        + 2'(occ_dec1_t4_i && (occ_dec1_part_t4_i == part));
    assign stash_up = {1'b0, stash_inc_t4_i && (stash_inc_part_t4_i == part)};
    assign stash_down = 2'(stash_dec0_t4_i && (stash_dec0_part_t4_i == part))
        + 2'(stash_dec1_t4_i && (stash_dec1_part_t4_i == part));

    // One add of the net step (+1 to -2, two's complement) per counter
    assign occ_step = occ_up - occ_down;
    assign stash_step = stash_up - stash_down;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_q[part] <= '0;
      end else if (occ_step != '0) begin
        occ_q[part] <= occ_q[part] + {{(KN_QUOTA_W - 2) {occ_step[1]}}, occ_step};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stash_occ_q[part] <= '0;
      end else if (stash_step != '0) begin
        stash_occ_q[part] <= stash_occ_q[part] + {{(KN_QUOTA_W - 2) {stash_step[1]}}, stash_step};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stash_quota_q[part] <= '0;
      end else if (part_wr_i && (part_wr_idx_i == KN_PART_W'(part))) begin
        stash_quota_q[part] <= part_wr_stash_quota_i;
      end
    end

    // At the stash quota once the commit in T4 is counted: the headroom (the
    // stash quota less the stash occupancy, signed) is at most that commit's
    // step (+1 to -2). Both operands are flops, so the subtract starts the
    // cycle and only a sign and zero test follows.
    assign room = {1'b0, stash_quota_q[part]} - {1'b0, stash_occ_q[part]};
    assign room_negative = room[RoomW-1];
    assign room_low = room[RoomW-1:1] == '0;
    assign room_minus_one = &room;

    always_comb begin
      unique case (stash_step)
        2'b01:   stash_full_t3_o[part] = room_negative || room_low;
        2'b00:   stash_full_t3_o[part] = room_negative || (room_low && !room[0]);
        2'b11:   stash_full_t3_o[part] = room_negative;
        default: stash_full_t3_o[part] = room_negative && !room_minus_one;
      endcase
    end
  end

  // Hit and miss counts. An update reads its row from the update copy in T4
  // and writes both copies in T5; the status copy serves the monitor reads.
  // The row written in the cycle of a read is not in the read data, so the
  // last write is kept and forwarded to the next update and status answer.
  typedef struct packed {
    logic [KN_TP_STAT_W-1:0] hits;
    logic [KN_TP_STAT_W-1:0] misses;
  } count_row_t;

  logic count_init_q;
  logic [KN_PART_W-1:0] count_init_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_init_q <= 1'b1;
      count_init_part_q <= '0;
    end else if (count_init_q) begin
      count_init_part_q <= count_init_part_q + 1'b1;
      if (count_init_part_q == KN_PART_W'(KN_PARTS - 1)) begin
        count_init_q <= 1'b0;
      end
    end
  end

  logic count_t4;
  logic count_t5_q;
  logic hit_t5_q;
  logic miss_t5_q;
  logic [KN_PART_W-1:0] count_part_t5_q;
  count_row_t count_rd_row_t5;
  count_row_t count_base_t5;
  count_row_t count_wr_row;
  logic count_we;
  logic [KN_PART_W-1:0] count_wr_part;
  logic last_wr_q;
  logic [KN_PART_W-1:0] last_wr_part_q;
  count_row_t last_wr_row_q;

  assign count_t4 = hit_t4_i || miss_t4_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_t5_q <= 1'b0;
    end else begin
      count_t5_q <= count_t4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_t4) begin
      hit_t5_q <= hit_t4_i;
      miss_t5_q <= miss_t4_i;
      count_part_t5_q <= count_part_t4_i;
    end
  end

  kn_ram_1r1w #(
      .DEPTH(KN_PARTS),
      .WIDTH($bits(count_row_t))
  ) u_count_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (count_we),
      .waddr_i   (count_wr_part),
      .wdata_i   (count_wr_row),
      .re_i      (count_t4),
      .raddr_i   (count_part_t4_i),
      .rdata_o   (count_rd_row_t5)
  );

  assign count_base_t5 = (last_wr_q && (last_wr_part_q == count_part_t5_q))
      ? last_wr_row_q : count_rd_row_t5;

  always_comb begin
    count_wr_row = '{
        hits: count_base_t5.hits + KN_TP_STAT_W'(hit_t5_q),
        misses: count_base_t5.misses + KN_TP_STAT_W'(miss_t5_q)
    };
    count_we = count_t5_q;
    count_wr_part = count_part_t5_q;
    if (count_init_q) begin
      count_wr_row = '0;
      count_we = 1'b1;
      count_wr_part = count_init_part_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_wr_q <= 1'b0;
    end else begin
      last_wr_q <= count_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_we) begin
      last_wr_part_q <= count_wr_part;
      last_wr_row_q  <= count_wr_row;
    end
  end

  logic count_stat_rd;
  logic count_stat_q;
  logic [KN_PART_W-1:0] count_stat_part_q;
  count_row_t count_stat_rd_row;
  count_row_t count_stat_row;

  assign count_stat_rd = stat_req_i && (stat_req_info_i.kind inside {KN_STAT_HITS, KN_STAT_MISSES});

  kn_ram_1r1w #(
      .DEPTH(KN_PARTS),
      .WIDTH($bits(count_row_t))
  ) u_count_stat_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (count_we),
      .waddr_i   (count_wr_part),
      .wdata_i   (count_wr_row),
      .re_i      (count_stat_rd),
      .raddr_i   (stat_req_info_i.part),
      .rdata_o   (count_stat_rd_row)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_stat_q <= 1'b0;
    end else begin
      count_stat_q <= count_stat_rd;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_stat_rd) begin
      count_stat_part_q <= stat_req_info_i.part;
    end
  end

  assign count_stat_row = (last_wr_q && (last_wr_part_q == count_stat_part_q))
      ? last_wr_row_q : count_stat_rd_row;

  // Quota compare. The pipe never stalls, so the operation in T2 is the one
  // picked two cycles earlier. Its partition is kept one-hot, and the
  // occupancy is read by an AND-OR select instead of a 64:1 multiplexer whose
  // index would drive 16 x 32 loads.
  logic [KN_PART_W-1:0] part_t1_q;
  logic [KN_PARTS-1:0] part_t2_q;
  logic [KN_QUOTA_W-1:0] occ_t2;
  logic [1:0][KN_QUOTA_W:0] occ_counted;

  always_ff @(posedge clk_i) begin
    part_t1_q <= part_rd_idx_i;
    part_t2_q <= KN_PARTS'(1) << part_t1_q;
  end

  always_comb begin
    occ_t2 = '0;
    for (int unsigned part = 0; part < KN_PARTS; part++) begin
      occ_t2 = occ_t2 | (part_t2_q[part] ? occ_q[part] : '0);
    end
    for (int unsigned taken = 0; taken < 2; taken++) begin
      occ_counted[taken]   = {1'b0, occ_t2} + (KN_QUOTA_W + 1)'(pend_alloc_t2_i[taken]);
      at_quota_t2_o[taken] = occ_counted[taken] >= {1'b0, quota_t2_i};
    end
  end

  assign above_quota_t2_o = occ_t2 > quota_t2_i;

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
  logic [RrpvValues-1:0] rrpv_present;
  logic [RrpvValues-1:0] rrpv_above;
  logic [KN_RRPV_W-1:0] rrpv_max;
  logic [KN_RRPV_W-1:0] rrpv_age;
  logic [KN_WAYS-1:0] alloc_first;
  logic [KN_WAYS-1:0] evict_first;
  logic [KN_WAY_W-1:0] alloc_way;
  logic [KN_WAY_W-1:0] evict_way;

  // Entries and RRPVs after the writes of T4, as kn_tp_correct forms them
  kn_tp_entry_t [KN_WAYS-1:0] entry_t3;
  logic [KN_TP_RRIP_W-1:0] rrip_t3;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry_t3[way] = tag_we_t4_i[way] ? entry_t4_i[way] : entry_t3_i[way];
      if (way_off_t3_i[way]) begin
        entry_t3[way] = '0;
      end
    end
  end

  assign rrip_t3 = rrip_we_t4_i ? rrip_t4_i : rrip_t3_i;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      valid[way] = entry_t3[way].valid;
      dirty[way] = entry_t3[way].dirty;
      own[way]   = entry_t3[way].valid && (entry_t3[way].part == part_t3_i);
      rrpv[way]  = rrip_t3[way*KN_RRPV_W+:KN_RRPV_W];
    end
  end

  // Candidates: at the quota only own lines
  assign candidates = way_mask_t3_i & alloc_ways_i & ~pending_t3_i & (at_quota_t3_i ? own : '1);
  assign own_evictable = own & ~pwr_down_i & ~pending_t3_i & ~(need_clean_t3_i ? dirty : '0);
  assign invalid_candidates = candidates & ~valid;

  // Highest RRPV among the candidates, from one presence flag per value. A
  // candidate is at the maximum when no candidate has a higher value.
  always_comb begin
    for (int unsigned value = 0; value < RrpvValues; value++) begin
      logic [KN_WAYS-1:0] at_value;
      for (int unsigned way = 0; way < KN_WAYS; way++) begin
        at_value[way] = candidates[way] && (rrpv[way] == KN_RRPV_W'(value));
      end
      rrpv_present[value] = at_value != '0;
    end
    rrpv_max   = '0;
    rrpv_above = '0;
    for (int unsigned value = 0; value < RrpvValues; value++) begin
      if (rrpv_present[value]) begin
        rrpv_max = KN_RRPV_W'(value);
      end
      for (int unsigned higher = value + 1; higher < RrpvValues; higher++) begin
        rrpv_above[value] = rrpv_above[value] || rrpv_present[higher];
      end
    end
  end

  assign rrpv_age = RrpvMax - rrpv_max;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      max_candidates[way] = candidates[way] && !rrpv_above[rrpv[way]];
    end
  end

  // Own line outside the mask first
  assign evict_choice = ((own_evictable & ~way_mask_t3_i) != '0)
      ? (own_evictable & ~way_mask_t3_i) : own_evictable;

  assign alloc_first = kn_first_way(
      (invalid_candidates != '0) ? invalid_candidates : max_candidates
  );
  assign alloc_way = kn_way_index(alloc_first);
  assign evict_first = kn_first_way(evict_choice);
  assign evict_way = kn_way_index(evict_first);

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

  // Aging of the candidates, and the insertion value in the allocated way
  // (way 0 when there is no candidate, where nothing reads it)
  always_comb begin
    rrip_t3_o = rrip_t3;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (alloc_first[way] || ((way == 0) && (alloc_first == '0))) begin
        rrip_t3_o[way*KN_RRPV_W+:KN_RRPV_W] = insert_rrpv_t3_i;
      end else if (candidates[way] && (invalid_candidates == '0)) begin
        rrip_t3_o[way*KN_RRPV_W+:KN_RRPV_W] = rrpv[way] + rrpv_age;
      end
    end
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
      default: stat_data = '0;
    endcase
  end

  logic stat_hits_q;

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
      stat_hits_q <= stat_req_info_i.kind == KN_STAT_HITS;
    end
  end

  assign stat_valid_o = stat_valid_q;

  always_comb begin
    stat_data_o = stat_data_q;
    if (count_stat_q) begin
      stat_data_o = 64'(stat_hits_q ? count_stat_row.hits : count_stat_row.misses);
    end
  end

endmodule
