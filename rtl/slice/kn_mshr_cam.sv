// Line CAM of kn_mshr: the entry records with their valid bits, the T2 line
// and set lookups, the repair record and hold, and retirement with the free
// counts and the allocation index.
//
// The set match and the pending ways are registered at the end of T1 against
// the table as T2 will see it, so the uncorrectable ways named in T2 only
// pass through the way select of the repair record. Retirement stays beside
// the valid bits because a T2 lookup that names an entry blocks it in that
// very cycle, and the allocation index is registered from the next valid
// bits. The other parts of kn_mshr hear of a retirement from the registered
// retire port.
module kn_mshr_cam
  import kn_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned NUM_ENTRIES = KN_MSHRS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned CountW = KN_SEC_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag-pipe lookup in T2, with the set of that lookup a cycle early
    input  logic           [    SET_W-1:0] tagpipe_mshr_set_t1_i,
    input  logic           [KN_LINE_W-1:0] tagpipe_mshr_line_t2_i,
    output logic                           mshr_tagpipe_hit_t2_o,
    output logic           [KN_MSHR_W-1:0] mshr_tagpipe_idx_t2_o,
    output logic                           mshr_tagpipe_no_alloc_t2_o,
    output logic                           mshr_tagpipe_wr_reserved_t2_o,
    output logic                           mshr_tagpipe_merging_t2_o,
    output logic                           mshr_tagpipe_sec_full_t2_o,
    output logic           [   KN_SEC_W:0] mshr_tagpipe_sec_count_t2_o,
    output logic           [  KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2_o,
    input  logic           [  KN_WAYS-1:0] tagpipe_mshr_repair_ways_t2_i,
    output logic                           mshr_tagpipe_repair_t2_o,
    output kn_mshr_alloc_t                 mshr_tagpipe_repair_info_t2_o,
    output logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t2_o,
    output logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t3_o,

    // Tag-pipe commit in T4
    input  logic                           tagpipe_mshr_alloc_t4_i,
    input  kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_i,
    input  logic                           tagpipe_mshr_append_t4_i,
    input  logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_i,
    input  kn_op_e                         tagpipe_mshr_append_op_t4_i,
    output logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_o,
    input  logic                           tagpipe_mshr_repair_done_t4_i,
    input  logic                           tagpipe_mshr_inval_done_t4_i,
    input  logic           [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_i,

    // Retirement event
    output logic                 mshr_tagpipe_retire_o,
    output logic [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_o,
    output logic [KN_LINE_W-1:0] mshr_tagpipe_retire_line_o,

    // Bank write of the oldest closed list
    input logic                 data_mshr_merge_done_i,
    input logic                 data_mshr_merge_err_i,
    input logic [KN_MSHR_W-1:0] done_idx_i,
    input logic                 done_no_alloc_i,

    // Entry states and list lengths
    input logic [NUM_ENTRIES-1:0]             merging_i,
    input logic [NUM_ENTRIES-1:0]             retire_wait_i,
    input logic [NUM_ENTRIES-1:0][CountW-1:0] count_i,

    // Tracked writes completed, and the parked reads they release a cycle
    // later
    input  logic                   mem_mshr_trk_freed_i,
    input  logic [  KN_LINE_W-1:0] mem_mshr_trk_freed_line_i,
    output logic [NUM_ENTRIES-1:0] park_release_o
);

  localparam int unsigned EntryW = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam logic [CountW-1:0] ListFull = CountW'(KN_SEC_MAX);
  localparam logic [KN_MSHR_W:0] AllFree = (KN_MSHR_W + 1)'(NUM_ENTRIES);

  typedef logic [EntryW-1:0] entry_idx_t;

  // Entry table
  logic [NUM_ENTRIES-1:0] valid_q;
  logic [NUM_ENTRIES-1:0] valid_d;
  kn_mshr_alloc_t [NUM_ENTRIES-1:0] record_q;
  logic [KN_MSHR_W:0] free_count_q;
  entry_idx_t alloc_idx_q;
  entry_idx_t alloc_idx_d;
  logic [NUM_ENTRIES-1:0] alloc_onehot;
  logic append_dirty;

  assign mshr_tagpipe_alloc_idx_t4_o = KN_MSHR_W'(alloc_idx_q);
  assign mshr_tagpipe_free_count_t2_o = free_count_q;
  assign append_dirty = (tagpipe_mshr_append_op_t4_i == KN_OP_WRITE) ||
      (tagpipe_mshr_append_op_t4_i == KN_OP_ATOMIC);

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      alloc_onehot[i] = tagpipe_mshr_alloc_t4_i && alloc_idx_q == entry_idx_t'(i);
    end
  end

  // Records; an appended write or atomic turns the pending way's copy dirty
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_record
    always_ff @(posedge clk_i) begin
      if (alloc_onehot[i]) begin
        record_q[i] <= tagpipe_mshr_alloc_info_t4_i;
      end else if (tagpipe_mshr_append_t4_i && append_dirty &&
                   tagpipe_mshr_append_idx_t4_i[EntryW-1:0] == entry_idx_t'(i)) begin
        record_q[i].dirty <= 1'b1;
      end
    end
  end

  // T1 set match and pending ways against the table as T2 will see it. The
  // allocated entry takes its set and way from the allocation record.
  logic [NUM_ENTRIES-1:0] set_hit_q;
  logic [NUM_ENTRIES-1:0] set_hit_d;
  logic [KN_WAYS-1:0][NUM_ENTRIES-1:0] pending_sel_d;
  logic [KN_WAYS-1:0] pending_ways_q;
  logic [KN_WAYS-1:0] pending_ways_d;
  logic alloc_set_hit;

  assign alloc_set_hit = !tagpipe_mshr_alloc_info_t4_i.no_alloc
      && (tagpipe_mshr_alloc_info_t4_i.line[SET_W-1:0] == tagpipe_mshr_set_t1_i);

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic [KN_WAY_W-1:0] way;
      if (alloc_onehot[i]) begin
        set_hit_d[i] = alloc_set_hit;
        way = tagpipe_mshr_alloc_info_t4_i.way;
      end else begin
        set_hit_d[i] = valid_d[i] && !record_q[i].no_alloc
            && (record_q[i].line[SET_W-1:0] == tagpipe_mshr_set_t1_i);
        way = record_q[i].way;
      end
      for (int w = 0; w < KN_WAYS; w++) begin
        pending_sel_d[w][i] = set_hit_d[i] && (way == KN_WAY_W'(w));
      end
    end
    for (int w = 0; w < KN_WAYS; w++) begin
      pending_ways_d[w] = |pending_sel_d[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_hit_q <= '0;
      pending_ways_q <= '0;
    end else begin
      set_hit_q <= set_hit_d;
      pending_ways_q <= pending_ways_d;
    end
  end

  assign mshr_tagpipe_pending_ways_t2_o = pending_ways_q;

  // T2 line lookup
  logic [NUM_ENTRIES-1:0] line_hit;
  entry_idx_t hit_idx;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      line_hit[i] = valid_q[i] && (record_q[i].line == tagpipe_mshr_line_t2_i);
    end
  end

  always_comb begin
    hit_idx = '0;
    mshr_tagpipe_no_alloc_t2_o = 1'b0;
    mshr_tagpipe_wr_reserved_t2_o = 1'b0;
    mshr_tagpipe_merging_t2_o = 1'b0;
    mshr_tagpipe_sec_full_t2_o = 1'b0;
    mshr_tagpipe_sec_count_t2_o = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (line_hit[i]) begin
        hit_idx |= entry_idx_t'(i);
        mshr_tagpipe_no_alloc_t2_o |= record_q[i].no_alloc;
        mshr_tagpipe_wr_reserved_t2_o |= record_q[i].wr_reserved;
        mshr_tagpipe_merging_t2_o |= merging_i[i];
        mshr_tagpipe_sec_full_t2_o |= (count_i[i] == ListFull);
        mshr_tagpipe_sec_count_t2_o |= (KN_SEC_W + 1)'(count_i[i]);
      end
    end
  end

  assign mshr_tagpipe_hit_t2_o = |line_hit;
  assign mshr_tagpipe_idx_t2_o = KN_MSHR_W'(hit_idx);

  // Repair record. Of the uncorrectable ways that the tag pipe names, we
  // return the lowest pending one, so one lookup repairs one way and a
  // single select serves all sixteen. The tag pipe rebuilds the way from the
  // tag, partition and stash bit only, so the other fields stay zero and the
  // set bits come from the lookup itself.
  logic [KN_WAYS-1:0] repair_ways;
  logic repair_any;
  logic [KN_WAY_W-1:0] repair_way;
  logic [NUM_ENTRIES-1:0] repair_sel;
  logic [KN_LINE_W-SET_W-1:0] repair_tag;
  logic [KN_PART_W-1:0] repair_part;
  logic repair_stash;

  assign repair_ways = tagpipe_mshr_repair_ways_t2_i & pending_ways_q;
  assign repair_any  = repair_ways != '0;

  // The entry is chosen by a compare with the encoded way. The encoder is
  // written as two levels of four, because the priority chain that a loop
  // gives was mapped as a ripple of ten gates on this path.
  // Lowest set bit of four, from the three below the top one, which is the
  // lowest only when they are all clear
  function automatic logic [1:0] lowest_of_four(logic [2:0] bits);
    return {!bits[0] && !bits[1], !bits[0] && (bits[1] || !bits[2])};
  endfunction

  logic [KN_WAYS/4-2:0] repair_group_any;
  logic [KN_WAYS/4-1:0][1:0] repair_group_low;
  logic [1:0] repair_group;

  always_comb begin
    for (int g = 0; g < KN_WAYS / 4; g++) begin
      repair_group_low[g] = lowest_of_four(repair_ways[4*g+:3]);
    end
    for (int g = 0; g < KN_WAYS / 4 - 1; g++) begin
      repair_group_any[g] = repair_ways[4*g+:4] != '0;
    end
  end

  assign repair_group = lowest_of_four(repair_group_any);
  assign repair_way   = {repair_group, repair_group_low[repair_group]};

  always_comb begin
    repair_tag   = '0;
    repair_part  = '0;
    repair_stash = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      repair_sel[i] = repair_any && set_hit_q[i] && (record_q[i].way == repair_way);
      repair_tag |= {(KN_LINE_W - SET_W) {repair_sel[i]}} & record_q[i].line[KN_LINE_W-1:SET_W];
      repair_part |= {KN_PART_W{repair_sel[i]}} & record_q[i].part;
      repair_stash |= repair_sel[i] & record_q[i].stash;
    end
  end

  assign mshr_tagpipe_repair_t2_o = repair_any;

  always_comb begin
    mshr_tagpipe_repair_info_t2_o       = '0;
    mshr_tagpipe_repair_info_t2_o.line  = {repair_tag, tagpipe_mshr_line_t2_i[SET_W-1:0]};
    mshr_tagpipe_repair_info_t2_o.way   = repair_way;
    mshr_tagpipe_repair_info_t2_o.part  = repair_part;
    mshr_tagpipe_repair_info_t2_o.stash = repair_stash;
  end

  // Repair hold. Every entry whose way a lookup names is held, the one
  // rebuilt now as well as those left for a later pass, because a pass can
  // also be replayed before its write. The record's entry is followed to T4,
  // where the write of its rebuilt way releases it. The named ways are
  // registered and matched against the entries in T3, which keeps the
  // entries' way selects off the named-way input, and while the lookup is in
  // T2 every entry of its set is kept from retiring if it names any pending
  // way. A write releases the namings of the passes behind it as well,
  // because a pass whose T3 takes the write of the pass ahead writes
  // nothing itself.
  // The entry can then retire while a younger record of it is in T3 and be
  // allocated again by that record's own operation in T4. A release in the
  // cycle of an allocation of its entry is therefore dropped, which ties
  // every release to the allocation that its record was read from.
  logic [KN_WAYS-1:0] named_t3_q;
  logic [NUM_ENTRIES-1:0] set_hit_t3_q;
  logic [NUM_ENTRIES-1:0] repair_named_t3;
  logic [NUM_ENTRIES-1:0] repair_sel_t3_q;
  logic [NUM_ENTRIES-1:0] repair_sel_t4_q;
  logic [NUM_ENTRIES-1:0] hold_q;
  logic [NUM_ENTRIES-1:0] hold_kept;
  logic [NUM_ENTRIES-1:0] hold_release;
  logic [NUM_ENTRIES-1:0] retire_blocked;
  logic [NUM_ENTRIES-1:0] retire_blocked_early;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      repair_named_t3[i] = set_hit_t3_q[i] && named_t3_q[record_q[i].way];
      hold_release[i] = tagpipe_mshr_repair_done_t4_i && repair_sel_t4_q[i] && !alloc_onehot[i];
      hold_kept[i] = (repair_named_t3[i] || hold_q[i]) && !hold_release[i];
      retire_blocked[i] = (set_hit_q[i] && repair_any) || hold_kept[i];
      // Entries that may not retire in this cycle, from flops alone
      retire_blocked_early[i] = set_hit_q[i] || repair_named_t3[i] || hold_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      named_t3_q <= '0;
      set_hit_t3_q <= '0;
      repair_sel_t3_q <= '0;
      repair_sel_t4_q <= '0;
      hold_q <= '0;
    end else begin
      named_t3_q <= repair_ways;
      set_hit_t3_q <= set_hit_q;
      repair_sel_t3_q <= repair_sel;
      repair_sel_t4_q <= repair_sel_t3_q;
      hold_q <= hold_kept;
    end
  end

  // Retirement, one per cycle and the lowest index first. An entry that
  // waits in the retire state keeps that state for one cycle after it
  // retires, until kn_mshr_issue sees the retire port, so it is taken only
  // while valid.
  logic [NUM_ENTRIES-1:0] retire_ready;
  logic [NUM_ENTRIES-1:0] retire_want;
  logic retire_now;
  entry_idx_t retire_pick;
  logic retire_q;
  entry_idx_t retire_idx_q;
  logic merge_retire;
  entry_idx_t done_idx;
  entry_idx_t inval_done_idx;

  assign done_idx = done_idx_i[EntryW-1:0];
  assign inval_done_idx = tagpipe_mshr_inval_idx_t4_i[EntryW-1:0];
  assign merge_retire = data_mshr_merge_done_i && !(data_mshr_merge_err_i && !done_no_alloc_i);

  // T3 count. A good merge result retires an entry in this very cycle, and
  // that entry is free for the T4 of the next cycle, so T3 may count it now.
  // Only the shallow merge term is used; other retirements show up a cycle
  // later through the registered count. An entry that is held for a repair,
  // named in T3, or whose set T2 looks up now, may not retire and is left
  // out.
  assign mshr_tagpipe_free_count_t3_o = free_count_q +
      (KN_MSHR_W + 1)'(data_mshr_merge_done_i && !data_mshr_merge_err_i &&
      !retire_blocked_early[done_idx]);

  always_comb begin
    retire_pick = '0;
    for (int i = NUM_ENTRIES - 1; i >= 0; i--) begin
      retire_ready[i] = (valid_q[i] && retire_wait_i[i]) ||
          (merge_retire && done_idx == entry_idx_t'(i)) ||
          (tagpipe_mshr_inval_done_t4_i && inval_done_idx == entry_idx_t'(i));
      retire_want[i] = retire_ready[i] && !retire_blocked[i];
      if (retire_want[i]) begin
        retire_pick = entry_idx_t'(i);
      end
    end
  end

  assign retire_now = (retire_want != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q     <= 1'b0;
      retire_idx_q <= '0;
    end else begin
      retire_q <= retire_now;
      if (retire_now) begin
        retire_idx_q <= retire_pick;
      end
    end
  end

  assign mshr_tagpipe_retire_o = retire_q;
  assign mshr_tagpipe_retire_idx_o = KN_MSHR_W'(retire_idx_q);

  // Retired line from a copy of the record, read in the retiring cycle
  kn_ram_1r1w #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(KN_LINE_W)
  ) u_retire_line_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (tagpipe_mshr_alloc_t4_i),
      .waddr_i   (alloc_idx_q),
      .wdata_i   (tagpipe_mshr_alloc_info_t4_i.line),
      .re_i      (retire_now),
      .raddr_i   (retire_pick),
      .rdata_o   (mshr_tagpipe_retire_line_o)
  );

  // Valid bits and the lowest entry that will be free in the next cycle
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      valid_d[i] = alloc_onehot[i] ||
          (valid_q[i] && !(retire_want[i] && retire_pick == entry_idx_t'(i)));
    end
    alloc_idx_d = '0;
    for (int i = NUM_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_d[i]) begin
        alloc_idx_d = entry_idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      alloc_idx_q <= '0;
      free_count_q <= AllFree;
    end else begin
      valid_q <= valid_d;
      alloc_idx_q <= alloc_idx_d;
      free_count_q <= free_count_q + (KN_MSHR_W + 1)'(retire_now) -
          (KN_MSHR_W + 1)'(tagpipe_mshr_alloc_t4_i);
    end
  end

  // Parked reads that a completed write to their line releases. The match
  // is registered, and an entry allocated in the cycle of the match is left
  // out, since its record is written only at the end of that cycle.
  logic [NUM_ENTRIES-1:0] park_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_release_q <= '0;
    end else begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        park_release_q[i] <= mem_mshr_trk_freed_i && !alloc_onehot[i] &&
            (record_q[i].line == mem_mshr_trk_freed_line_i);
      end
    end
  end

  assign park_release_o = park_release_q;

endmodule
