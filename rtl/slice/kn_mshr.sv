// Miss status holding registers: line CAM, secondary lists, memory read
// issue and fill-error invalidation
//
// An entry is allocated in T4 at the lowest free index and sends one request
// to kn_mem, a memory read or a copy from a write-back entry. A read that
// kn_mem refuses because a write to its line is still tracked is parked until
// a tracked write of that line completes, then offered again. When kn_data
// starts the fill merge we walk the secondary list out of a small RAM, one
// element per cycle, and keep the tail open while an op that may still append
// is in T3 or T4. The entry retires after the merge, or after the invalidation
// that follows a failed fill has committed. An entry whose way a T2 lookup
// found uncorrectable is held back from retirement until the tag pipe writes
// that way's rebuilt tag, so a later repair pass still finds the way pending.
// Fields that are searched stay in flops. The fields read by entry index come
// from copies of the record in RAM, one per read point, each read a cycle
// before its reader needs it.
module kn_mshr
  import kn_pkg::*;
  import kn_mshr_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned NUM_ENTRIES = KN_MSHRS,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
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
    input  kn_sec_t                        tagpipe_mshr_sec_t4_i,
    output logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_o,
    input  logic                           tagpipe_mshr_repair_done_t4_i,
    input  logic                           tagpipe_mshr_inval_done_t4_i,
    input  logic           [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_i,

    // Retirement event
    output logic                 mshr_tagpipe_retire_o,
    output logic [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_o,
    output logic [KN_LINE_W-1:0] mshr_tagpipe_retire_line_o,

    // Fill merge in kn_data
    input  logic                          data_mshr_merge_start_i,
    input  logic          [KN_MSHR_W-1:0] data_mshr_merge_idx_i,
    output kn_mshr_info_t                 mshr_data_info_o,
    output logic                          mshr_data_sec_valid_o,
    output kn_sec_t                       mshr_data_sec_o,
    output logic                          mshr_data_sec_last_o,
    input  logic                          data_mshr_sec_pop_i,
    input  logic                          data_mshr_merge_done_i,
    input  logic                          data_mshr_merge_err_i,

    // Fill-error invalidation toward ingress
    output logic        mshr_ingress_inval_valid_o,
    output kn_pipe_op_t mshr_ingress_inval_op_o,
    input  logic        ingress_mshr_inval_ready_i,

    // Memory read and forward requests toward kn_mem
    output logic         mshr_mem_req_valid_o,
    output kn_mshr_req_t mshr_mem_req_o,
    input  logic         mem_mshr_req_ready_i,
    input  logic         mem_mshr_req_blocked_i,

    // Fill accepted by kn_data and tracked writes completed
    input logic                 mem_mshr_fill_i,
    input logic [KN_MSHR_W-1:0] mem_mshr_fill_idx_i,
    input logic                 mem_mshr_trk_freed_i,
    input logic [KN_LINE_W-1:0] mem_mshr_trk_freed_line_i,

    // Line of an entry, for the memory read error record, a cycle after
    // the fill that names it
    input  logic [KN_MSHR_W-1:0] mem_mshr_line_idx_i,
    output logic [KN_LINE_W-1:0] mshr_mem_line_o
);

  localparam int unsigned EntryW = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int unsigned SlotW = KN_SEC_W;
  localparam int unsigned ListDepth = NUM_ENTRIES * KN_SEC_MAX;
  localparam int unsigned ListAddrW = EntryW + SlotW;
  localparam int unsigned CountW = KN_SEC_W + 1;
  localparam logic [CountW-1:0] ListFull = CountW'(KN_SEC_MAX);
  localparam logic [KN_MSHR_W:0] AllFree = (KN_MSHR_W + 1)'(NUM_ENTRIES);

  typedef enum logic [3:0] {
    StFree,
    StIssue,
    StReq,
    StPark,
    StMem,
    StFilled,
    StMerge,
    StInval,
    StInvalWait,
    StRetire
  } entry_state_e;

  typedef logic [EntryW-1:0] entry_idx_t;

  // Entry table
  logic [NUM_ENTRIES-1:0] valid_q;
  logic [NUM_ENTRIES-1:0] valid_d;
  entry_state_e state_q[NUM_ENTRIES];
  entry_state_e state_d[NUM_ENTRIES];
  logic [CountW-1:0] count_q[NUM_ENTRIES];
  logic [CountW-1:0] count_d[NUM_ENTRIES];
  kn_mshr_alloc_t [NUM_ENTRIES-1:0] record_q;
  logic [NUM_ENTRIES-1:0] dirty_set;
  logic [KN_MSHR_W:0] free_count_q;

  // Commit decode
  entry_idx_t alloc_idx;
  entry_idx_t append_idx;
  entry_idx_t inval_done_idx;
  entry_idx_t fill_idx;
  entry_idx_t merge_start_idx;
  logic alloc_needs_req;

  assign append_idx = tagpipe_mshr_append_idx_t4_i[EntryW-1:0];
  assign inval_done_idx = tagpipe_mshr_inval_idx_t4_i[EntryW-1:0];
  assign fill_idx = mem_mshr_fill_idx_i[EntryW-1:0];
  assign merge_start_idx = data_mshr_merge_idx_i[EntryW-1:0];

  // Lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int i = NUM_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        alloc_idx = entry_idx_t'(i);
      end
    end
  end

  assign mshr_tagpipe_alloc_idx_t4_o  = KN_MSHR_W'(alloc_idx);
  assign mshr_tagpipe_free_count_t2_o = free_count_q;

  // Record copies in RAM, one per read point, written at allocation
  localparam int unsigned CopyInfo = 0;
  localparam int unsigned CopyRequest = 1;
  localparam int unsigned CopyRetire = 2;
  localparam int unsigned CopyInval = 3;
  localparam int unsigned CopyMemLine = 4;
  localparam int unsigned Copies = 5;

  logic [Copies-1:0] copy_re;
  entry_idx_t [Copies-1:0] copy_raddr;
  kn_mshr_alloc_t [Copies-1:0] copy_rdata;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_record_copy
    kn_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH($bits(kn_mshr_alloc_t))
    ) u_record_ram (
        .clk_i     (clk_i),
        .pwr_down_i(1'b0),
        .we_i      (tagpipe_mshr_alloc_t4_i),
        .waddr_i   (alloc_idx),
        .wdata_i   (tagpipe_mshr_alloc_info_t4_i),
        .re_i      (copy_re[copy]),
        .raddr_i   (copy_raddr[copy]),
        .rdata_o   (copy_rdata[copy])
    );
  end

  // T2 line and set lookup. The set match is made at the end of T1 against
  // the table as T2 will see it, which keeps the set compare off the path
  // from the tag pipeline's uncorrectable ways to the repair record.
  logic [NUM_ENTRIES-1:0] line_hit;
  logic [NUM_ENTRIES-1:0] set_hit_q;
  logic [NUM_ENTRIES-1:0] set_hit_d;
  logic [NUM_ENTRIES-1:0] merging;
  logic [NUM_ENTRIES-1:0] list_full;
  entry_idx_t hit_idx;
  logic alloc_set_hit;

  assign alloc_set_hit = !tagpipe_mshr_alloc_info_t4_i.no_alloc
      && (tagpipe_mshr_alloc_info_t4_i.line[SET_W-1:0] == tagpipe_mshr_set_t1_i);

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i)) begin
        set_hit_d[i] = alloc_set_hit;
      end else begin
        set_hit_d[i] = valid_d[i] && !record_q[i].no_alloc
            && (record_q[i].line[SET_W-1:0] == tagpipe_mshr_set_t1_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_hit_q <= '0;
    end else begin
      set_hit_q <= set_hit_d;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      line_hit[i] = valid_q[i] && (record_q[i].line == tagpipe_mshr_line_t2_i);
      merging[i] = (state_q[i] == StMerge) || (state_q[i] == StInval) ||
          (state_q[i] == StInvalWait) || (state_q[i] == StRetire);
      list_full[i] = (count_q[i] == ListFull);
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
        mshr_tagpipe_merging_t2_o |= merging[i];
        mshr_tagpipe_sec_full_t2_o |= list_full[i];
        mshr_tagpipe_sec_count_t2_o |= (KN_SEC_W + 1)'(count_q[i]);
      end
    end
  end

  assign mshr_tagpipe_hit_t2_o = |line_hit;
  assign mshr_tagpipe_idx_t2_o = KN_MSHR_W'(hit_idx);

  // Pending ways of the set
  logic [KN_WAYS-1:0][NUM_ENTRIES-1:0] pending_sel;

  always_comb begin
    for (int w = 0; w < KN_WAYS; w++) begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        pending_sel[w][i] = set_hit_q[i] && (record_q[i].way == KN_WAY_W'(w));
      end
      mshr_tagpipe_pending_ways_t2_o[w] = |pending_sel[w];
    end
  end

  // Repair record. Of the uncorrectable ways that the tag pipe names, we
  // return the lowest pending one, so one lookup repairs one way and a
  // single 64:1 select serves all sixteen. The tag pipe rebuilds the way from
  // the tag, partition and stash bit only, so the other fields stay zero and
  // the set bits come from the lookup itself.
  logic [KN_WAYS-1:0] repair_ways;
  logic [KN_WAYS-1:0] repair_first;
  logic [NUM_ENTRIES-1:0] repair_sel;
  logic [KN_LINE_W-SET_W-1:0] repair_tag;
  logic [KN_PART_W-1:0] repair_part;
  logic repair_stash;
  logic [KN_WAY_W-1:0] repair_way;

  assign repair_ways  = tagpipe_mshr_repair_ways_t2_i & mshr_tagpipe_pending_ways_t2_o;
  assign repair_first = repair_ways & ~(repair_ways - 1'b1);

  always_comb begin
    repair_tag   = '0;
    repair_part  = '0;
    repair_stash = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      repair_sel[i] = set_hit_q[i] && repair_first[record_q[i].way];
      repair_tag |= {(KN_LINE_W - SET_W) {repair_sel[i]}} & record_q[i].line[KN_LINE_W-1:SET_W];
      repair_part |= {KN_PART_W{repair_sel[i]}} & record_q[i].part;
      repair_stash |= repair_sel[i] & record_q[i].stash;
    end
  end

  always_comb begin
    repair_way = '0;
    for (int w = 0; w < KN_WAYS; w++) begin
      if (repair_first[w]) begin
        repair_way = KN_WAY_W'(w);
      end
    end
  end

  assign mshr_tagpipe_repair_t2_o = repair_ways != '0;

  // Repair hold. Every entry whose way this lookup names is held, the one
  // rebuilt now as well as those left for a later pass, because a pass can
  // also be replayed before its write. The record's entry is followed to T4,
  // where the write of its rebuilt way releases it. A lookup in this very
  // cycle blocks retirement at once, since the pass is already under way.
  // Another pass can release the entry while a record is still in T3, so the
  // entry may retire and be allocated again before that record's write. The
  // record is dropped when its entry is allocated in T3 or T4, which ties
  // every release to the allocation that the record was read from.
  logic [NUM_ENTRIES-1:0] alloc_onehot;
  logic [NUM_ENTRIES-1:0] repair_named;
  logic [NUM_ENTRIES-1:0] repair_sel_t3_q;
  logic [NUM_ENTRIES-1:0] repair_sel_t4_q;
  logic [NUM_ENTRIES-1:0] hold_q;
  logic [NUM_ENTRIES-1:0] hold_d;
  logic [NUM_ENTRIES-1:0] hold_release;
  logic [NUM_ENTRIES-1:0] retire_blocked;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      alloc_onehot[i]   = tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i);
      repair_named[i]   = set_hit_q[i] && tagpipe_mshr_repair_ways_t2_i[record_q[i].way];
      hold_release[i]   = tagpipe_mshr_repair_done_t4_i && repair_sel_t4_q[i] && !alloc_onehot[i];
      retire_blocked[i] = repair_named[i] || (hold_q[i] && !hold_release[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_sel_t3_q <= '0;
      repair_sel_t4_q <= '0;
    end else begin
      repair_sel_t3_q <= repair_sel;
      repair_sel_t4_q <= repair_sel_t3_q & ~alloc_onehot;
    end
  end

  always_comb begin
    mshr_tagpipe_repair_info_t2_o       = '0;
    mshr_tagpipe_repair_info_t2_o.line  = {repair_tag, tagpipe_mshr_line_t2_i[SET_W-1:0]};
    mshr_tagpipe_repair_info_t2_o.way   = repair_way;
    mshr_tagpipe_repair_info_t2_o.part  = repair_part;
    mshr_tagpipe_repair_info_t2_o.stash = repair_stash;
  end

  // Ops that may still append: a T2 hit that saw an open, not full list is
  // followed through T3 and T4, and an allocation covers the two younger ops
  // whose T2 lookup missed it but whose T3 correction makes them append.
  typedef struct packed {
    logic       valid;
    entry_idx_t idx;
  } holder_t;

  holder_t hit_t3_q;
  holder_t hit_t4_q;
  holder_t alloc_d1_q;
  holder_t alloc_d2_q;
  holder_t hit_t2;

  assign hit_t2.valid = mshr_tagpipe_hit_t2_o && !mshr_tagpipe_merging_t2_o &&
      !mshr_tagpipe_sec_full_t2_o;
  assign hit_t2.idx = hit_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_t3_q   <= '0;
      hit_t4_q   <= '0;
      alloc_d1_q <= '0;
      alloc_d2_q <= '0;
    end else begin
      hit_t3_q   <= hit_t2;
      hit_t4_q   <= hit_t3_q;
      alloc_d1_q <= '{valid: tagpipe_mshr_alloc_t4_i, idx: alloc_idx};
      alloc_d2_q <= alloc_d1_q;
    end
  end

  // Secondary list RAM, one write per cycle (allocation or append)
  logic list_we;
  logic [ListAddrW-1:0] list_waddr;
  logic list_re;
  logic [ListAddrW-1:0] list_raddr;
  kn_sec_t list_rdata;

  assign list_we = tagpipe_mshr_alloc_t4_i || tagpipe_mshr_append_t4_i;
  assign list_waddr = tagpipe_mshr_alloc_t4_i ? {alloc_idx, SlotW'(0)} :
      {append_idx, count_q[append_idx][SlotW-1:0]};

  kn_ram_1r1w #(
      .DEPTH(ListDepth),
      .WIDTH($bits(kn_sec_t))
  ) u_list_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (list_we),
      .waddr_i   (list_waddr),
      .wdata_i   (tagpipe_mshr_sec_t4_i),
      .re_i      (list_re),
      .raddr_i   (list_raddr),
      .rdata_o   (list_rdata)
  );

  // Fill merge walk
  logic merge_active_q;
  entry_idx_t merge_idx_q;
  logic [CountW-1:0] merge_pos_q;
  logic merge_fetched_q;
  logic merge_from_bypass_q;
  kn_sec_t merge_bypass_q;
  logic merge_holder;
  logic merge_tail;
  logic [CountW-1:0] merge_count;
  logic [CountW-1:0] fetch_pos;
  logic fetch_needed;
  logic fetch_from_ram;
  logic fetch_from_append;
  logic merge_close;
  entry_idx_t info_idx;

  assign merge_count = count_q[merge_idx_q];
  assign merge_holder = (hit_t3_q.valid && hit_t3_q.idx == merge_idx_q) ||
      (hit_t4_q.valid && hit_t4_q.idx == merge_idx_q) ||
      (alloc_d1_q.valid && alloc_d1_q.idx == merge_idx_q) ||
      (alloc_d2_q.valid && alloc_d2_q.idx == merge_idx_q);
  assign merge_tail = (merge_pos_q + 1'b1 == merge_count);

  assign mshr_data_sec_valid_o = merge_active_q && merge_fetched_q && !(merge_tail && merge_holder);
  assign mshr_data_sec_last_o = merge_tail && !merge_holder;
  assign mshr_data_sec_o = merge_from_bypass_q ? merge_bypass_q : list_rdata;
  assign merge_close = data_mshr_sec_pop_i && mshr_data_sec_last_o;

  // The next element comes from the RAM when it was written in an earlier
  // cycle, or from the append of this very cycle, which the RAM would miss.
  always_comb begin
    fetch_pos = merge_pos_q + CountW'(data_mshr_sec_pop_i);
    fetch_needed = merge_active_q && !merge_close && (data_mshr_sec_pop_i || !merge_fetched_q);
    fetch_from_ram = fetch_needed && (fetch_pos < merge_count);
    fetch_from_append = fetch_needed && !fetch_from_ram && tagpipe_mshr_append_t4_i &&
        (append_idx == merge_idx_q);
    list_re = data_mshr_merge_start_i || fetch_from_ram;
    list_raddr = data_mshr_merge_start_i ? {merge_start_idx, SlotW'(0)} :
        {merge_idx_q, fetch_pos[SlotW-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_active_q      <= 1'b0;
      merge_idx_q         <= '0;
      merge_pos_q         <= '0;
      merge_fetched_q     <= 1'b0;
      merge_from_bypass_q <= 1'b0;
    end else if (data_mshr_merge_start_i) begin
      merge_active_q      <= 1'b1;
      merge_idx_q         <= merge_start_idx;
      merge_pos_q         <= '0;
      merge_fetched_q     <= 1'b1;
      merge_from_bypass_q <= 1'b0;
    end else if (merge_active_q) begin
      merge_pos_q <= fetch_pos;
      if (merge_close) begin
        merge_active_q  <= 1'b0;
        merge_fetched_q <= 1'b0;
      end else if (fetch_needed) begin
        merge_fetched_q     <= fetch_from_ram || fetch_from_append;
        merge_from_bypass_q <= fetch_from_append;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_from_append) begin
      merge_bypass_q <= tagpipe_mshr_sec_t4_i;
    end
  end

  // The walk reads the entry from the cycle after its start. A start in the
  // cycle of the previous walk's last pop must not change what that pop sees.
  assign info_idx = merge_idx_q;
  assign copy_re[CopyInfo] = data_mshr_merge_start_i;
  assign copy_raddr[CopyInfo] = merge_start_idx;

  // Closed lists wait here for their bank write, so the next walk can start
  // in the cycle of the closing pop. Done and error name the oldest of them.
  localparam int unsigned DoneDepth = 4;
  entry_idx_t done_idx;

  kn_fifo #(
      .WIDTH(EntryW),
      .DEPTH(DoneDepth)
  ) u_done_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (merge_close),
      .data_i (merge_idx_q),
      // verilator lint_off PINCONNECTEMPTY
      .full_o (),
      // verilator lint_on PINCONNECTEMPTY
      .pop_i  (data_mshr_merge_done_i),
      .data_o (done_idx),
      // verilator lint_off PINCONNECTEMPTY
      .empty_o(),
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    mshr_data_info_o.line = copy_rdata[CopyInfo].line;
    mshr_data_info_o.way = copy_rdata[CopyInfo].way;
    mshr_data_info_o.no_alloc = copy_rdata[CopyInfo].no_alloc;
    mshr_data_info_o.part = copy_rdata[CopyInfo].part;
    mshr_data_info_o.count = count_q[info_idx];
    mshr_data_info_o.wr_reserved = copy_rdata[CopyInfo].wr_reserved;
    mshr_data_info_o.wr_wb_idx = copy_rdata[CopyInfo].wr_wb_idx;
    mshr_data_info_o.wr_trk_idx = copy_rdata[CopyInfo].wr_trk_idx;
  end

  // Request register toward kn_mem. A granted entry's request is read from
  // its record copy. A request loaded at allocation is held whole, because
  // the copy is written in that very cycle.
  logic req_valid_q;
  logic req_from_copy_q;
  entry_idx_t req_idx_q;
  kn_mshr_req_t req_alloc_q;
  kn_mshr_req_t req_out;
  entry_idx_t req_idx;
  logic req_done;
  logic req_slot_free;
  logic [NUM_ENTRIES-1:0] issue_pending;
  logic [NUM_ENTRIES-1:0] issue_grant;
  logic issue_load;
  logic alloc_load;
  entry_idx_t grant_idx;
  kn_mshr_req_t alloc_req;

  assign req_idx = req_idx_q;
  assign req_done = req_valid_q && (mem_mshr_req_ready_i || mem_mshr_req_blocked_i);
  assign req_slot_free = !req_valid_q || req_done;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      issue_pending[i] = (state_q[i] == StIssue);
    end
  end

  kn_rr_arb #(
      .N(NUM_ENTRIES)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (issue_pending),
      .gnt_o   (issue_grant),
      .accept_i(req_slot_free)
  );

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (issue_grant[i]) begin
        grant_idx |= entry_idx_t'(i);
      end
    end
  end

  // A request needs only part of the allocation record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kn_mshr_req_t request_of(kn_mshr_alloc_t record, entry_idx_t idx);
    kn_mshr_req_t request;
    request.fwd = record.fwd;
    request.idx = KN_MSHR_W'(idx);
    request.line = record.line;
    request.part = record.part;
    request.fwd_idx = record.fwd_idx;
    request.own_trk = record.wr_reserved;
    request.own_trk_idx = record.wr_trk_idx;
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_req = request_of(tagpipe_mshr_alloc_info_t4_i, alloc_idx);
  assign issue_load = req_slot_free && (issue_pending != '0);
  assign alloc_needs_req = tagpipe_mshr_alloc_t4_i;
  assign alloc_load = req_slot_free && !issue_load && alloc_needs_req;

  assign copy_re[CopyRequest] = issue_load;
  assign copy_raddr[CopyRequest] = grant_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_from_copy_q <= 1'b0;
      req_idx_q <= '0;
    end else if (req_slot_free) begin
      req_valid_q <= issue_load || alloc_load;
      if (issue_load) begin
        req_from_copy_q <= 1'b1;
        req_idx_q <= grant_idx;
      end else if (alloc_load) begin
        req_from_copy_q <= 1'b0;
        req_idx_q <= alloc_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_load) begin
      req_alloc_q <= alloc_req;
    end
  end

  always_comb begin
    req_out = req_from_copy_q ? request_of(copy_rdata[CopyRequest], req_idx_q) : req_alloc_q;
    req_out.idx = KN_MSHR_W'(req_idx_q);
  end
  assign mshr_mem_req_valid_o = req_valid_q;
  assign mshr_mem_req_o = req_out;

  // Parked reads that a completed write to their line releases
  logic [NUM_ENTRIES-1:0] park_release;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      park_release[i] = mem_mshr_trk_freed_i && (record_q[i].line == mem_mshr_trk_freed_line_i);
    end
  end

  // Fill-error invalidation register
  logic inval_valid_q;
  entry_idx_t inval_idx_q;
  logic [NUM_ENTRIES-1:0] inval_pending;
  entry_idx_t inval_pick;
  logic inval_load;

  logic [NUM_ENTRIES-1:0] inval_gnt;

  // Entries take turns, so a slow ingress cannot starve a high index
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      inval_pending[i] = (state_q[i] == StInval);
    end
  end

  assign inval_load = !inval_valid_q && (inval_pending != '0);
  assign copy_re[CopyInval] = inval_load;
  assign copy_raddr[CopyInval] = inval_pick;

  kn_rr_arb #(
      .N(NUM_ENTRIES)
  ) u_inval_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (inval_pending),
      .gnt_o   (inval_gnt),
      .accept_i(inval_load)
  );

  always_comb begin
    inval_pick = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (inval_gnt[i]) begin
        inval_pick |= entry_idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      inval_idx_q   <= '0;
    end else if (inval_load) begin
      inval_valid_q <= 1'b1;
      inval_idx_q   <= inval_pick;
    end else if (inval_valid_q && ingress_mshr_inval_ready_i) begin
      inval_valid_q <= 1'b0;
    end
  end

  always_comb begin
    mshr_ingress_inval_op_o = '0;
    mshr_ingress_inval_op_o.op = KN_OP_FILL_INVAL;
    mshr_ingress_inval_op_o.line = copy_rdata[CopyInval].line;
    mshr_ingress_inval_op_o.part = copy_rdata[CopyInval].part;
    mshr_ingress_inval_op_o.by_way = 1'b1;
    mshr_ingress_inval_op_o.way = copy_rdata[CopyInval].way;
    mshr_ingress_inval_op_o.mshr = KN_MSHR_W'(inval_idx_q);
  end

  assign mshr_ingress_inval_valid_o = inval_valid_q;

  // Retirement, one per cycle; the others and the held ones wait in StRetire
  logic [NUM_ENTRIES-1:0] retire_ready;
  logic [NUM_ENTRIES-1:0] retire_want;
  logic retire_now;
  entry_idx_t retire_pick;
  logic retire_q;
  entry_idx_t retire_idx_q;
  logic merge_retire;
  logic merge_inval;

  assign merge_retire = data_mshr_merge_done_i &&
      !(data_mshr_merge_err_i && !record_q[done_idx].no_alloc);
  assign merge_inval = data_mshr_merge_done_i && !merge_retire;

  // T3 count. A good merge result retires an entry in this very cycle, and
  // that entry is free for the T4 of the next cycle, so T3 may count it now.
  // Only the shallow merge term is used; other retirements show up a cycle
  // later through the registered count. An entry that is held for a repair,
  // or whose set T2 looks up now, may not retire and is left out.
  assign mshr_tagpipe_free_count_t3_o = free_count_q +
      (KN_MSHR_W + 1)'(data_mshr_merge_done_i && !data_mshr_merge_err_i && !hold_q[done_idx]
      && !set_hit_q[done_idx]);

  always_comb begin
    retire_pick = '0;
    for (int i = NUM_ENTRIES - 1; i >= 0; i--) begin
      retire_ready[i] = (state_q[i] == StRetire) ||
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

  assign copy_re[CopyRetire] = retire_now;
  assign copy_raddr[CopyRetire] = retire_pick;

  assign mshr_tagpipe_retire_o = retire_q;
  assign mshr_tagpipe_retire_idx_o = KN_MSHR_W'(retire_idx_q);
  assign mshr_tagpipe_retire_line_o = copy_rdata[CopyRetire].line;

  // Entry next state
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      valid_d[i]   = valid_q[i];
      state_d[i]   = state_q[i];
      count_d[i]   = count_q[i];
      dirty_set[i] = 1'b0;

      // Request outcome
      if (req_done && req_idx == entry_idx_t'(i)) begin
        if (mem_mshr_req_ready_i) begin
          state_d[i] = StMem;
        end else begin
          state_d[i] = park_release[i] ? StIssue : StPark;
        end
      end
      if (issue_load && issue_grant[i]) begin
        state_d[i] = StReq;
      end
      if (state_q[i] == StPark && park_release[i]) begin
        state_d[i] = StIssue;
      end

      // Fill and merge
      if (mem_mshr_fill_i && fill_idx == entry_idx_t'(i)) begin
        state_d[i] = StFilled;
      end
      if (data_mshr_merge_start_i && merge_start_idx == entry_idx_t'(i)) begin
        state_d[i] = StMerge;
      end
      if (merge_inval && done_idx == entry_idx_t'(i)) begin
        state_d[i] = StInval;
      end
      if (inval_load && inval_pick == entry_idx_t'(i)) begin
        state_d[i] = StInvalWait;
      end

      // Secondary append
      if (tagpipe_mshr_append_t4_i && append_idx == entry_idx_t'(i)) begin
        count_d[i] = count_q[i] + 1'b1;
        dirty_set[i] = (tagpipe_mshr_sec_t4_i.op == KN_OP_WRITE) ||
            (tagpipe_mshr_sec_t4_i.op == KN_OP_ATOMIC);
      end

      // Retirement
      if (retire_ready[i]) begin
        if (retire_want[i] && retire_pick == entry_idx_t'(i)) begin
          valid_d[i] = 1'b0;
          count_d[i] = '0;
          state_d[i] = StFree;
        end else begin
          state_d[i] = StRetire;
        end
      end

      // Allocation
      if (tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i)) begin
        valid_d[i] = 1'b1;
        count_d[i] = CountW'(1);
        state_d[i] = alloc_load ? StReq : StIssue;
      end
    end
  end

  // A lookup that finds the way uncorrectable again holds it anew
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      hold_d[i] = repair_named[i] || (hold_q[i] && !hold_release[i]);
      if (tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i)) begin
        hold_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      free_count_q <= AllFree;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        state_q[i] <= StFree;
        count_q[i] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      free_count_q <= free_count_q + (KN_MSHR_W + 1)'(retire_now) -
          (KN_MSHR_W + 1)'(tagpipe_mshr_alloc_t4_i);
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        state_q[i] <= state_d[i];
        count_q[i] <= count_d[i];
      end
    end
  end

  // Records; an appended write or atomic turns the pending way's copy dirty
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_record
    always_ff @(posedge clk_i) begin
      if (tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i)) begin
        record_q[i] <= tagpipe_mshr_alloc_info_t4_i;
      end else if (dirty_set[i]) begin
        record_q[i].dirty <= 1'b1;
      end
    end
  end

  // Line of the R beat taken as a fill, for kn_mem's error record in the
  // next cycle
  assign copy_re[CopyMemLine] = mem_mshr_fill_i;
  assign copy_raddr[CopyMemLine] = mem_mshr_line_idx_i[EntryW-1:0];
  assign mshr_mem_line_o = copy_rdata[CopyMemLine].line;

endmodule
