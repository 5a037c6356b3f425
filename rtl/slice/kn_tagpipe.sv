// Slice tag pipeline, five stages with one operation per cycle. T1 reads
// and checks the sixteen tag ways and T2 forwards older tag writes
// (kn_tp_array), T2 also looks up the neighbouring tables and prepares the
// decision (kn_tp_prep), T3 corrects by the commit in T4 (kn_tp_correct) and
// decides (kn_tp_decide), T4 commits and T5 issues to the data banks
// (kn_tp_commit). Hazards never stall the pipe, the operation is replayed
// through kn_replay_q instead.
module kn_tagpipe
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ingress: pick in cycle P, T1 in P+1
    input  logic                        ingress_tagpipe_valid_i,
    input  kn_pipe_op_t                 ingress_tagpipe_op_i,
    output logic                        tagpipe_ingress_init_done_o,
    output logic                        tagpipe_ingress_admit_o,
    output logic                        tagpipe_ingress_replay_valid_o,
    output kn_pipe_op_t                 tagpipe_ingress_replay_op_o,
    input  logic                        ingress_tagpipe_replay_pop_i,
    output logic                        tagpipe_ingress_wdb_free_o,
    output logic        [ KN_WDB_W-1:0] tagpipe_ingress_wdb_free_idx_o,
    output logic                        tagpipe_ingress_miss_alloc_o,
    output logic        [KN_PART_W-1:0] tagpipe_ingress_miss_part_o,

    // MSHR lookup in T2 (state at the start of the cycle), set a cycle early
    output logic           [    SET_W-1:0] tagpipe_mshr_set_t1_o,
    output logic           [KN_LINE_W-1:0] tagpipe_mshr_line_t2_o,
    input  logic                           mshr_tagpipe_hit_t2_i,
    input  logic           [KN_MSHR_W-1:0] mshr_tagpipe_idx_t2_i,
    input  logic                           mshr_tagpipe_no_alloc_t2_i,
    input  logic                           mshr_tagpipe_wr_reserved_t2_i,
    input  logic                           mshr_tagpipe_merging_t2_i,
    input  logic                           mshr_tagpipe_sec_full_t2_i,
    input  logic           [   KN_SEC_W:0] mshr_tagpipe_sec_count_t2_i,
    input  logic           [  KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2_i,
    output logic           [  KN_WAYS-1:0] tagpipe_mshr_repair_ways_t2_o,
    input  logic                           mshr_tagpipe_repair_t2_i,
    // A repair reads the line, way, partition and stash bit
    /* verilator lint_off UNUSEDSIGNAL */
    input  kn_mshr_alloc_t                 mshr_tagpipe_repair_info_t2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t2_i,

    // MSHR commit in T4
    output logic                           tagpipe_mshr_alloc_t4_o,
    output kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_o,
    output logic                           tagpipe_mshr_append_t4_o,
    output logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_o,
    output kn_sec_t                        tagpipe_mshr_sec_t4_o,
    input  logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_i,
    output logic                           tagpipe_mshr_repair_done_t4_o,
    output logic                           tagpipe_mshr_inval_done_t4_o,
    output logic           [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_o,

    // Write-back and write-tracking lookup in T2
    output logic [KN_LINE_W-1:0] tagpipe_mem_line_t2_o,
    input  logic                 mem_tagpipe_wb_hit_t2_i,
    input  logic                 mem_tagpipe_wb_fwd_t2_i,
    input  logic [  KN_WB_W-1:0] mem_tagpipe_wb_fwd_idx_t2_i,
    input  logic                 mem_tagpipe_trk_hit_t2_i,
    input  logic [    KN_WB_W:0] mem_tagpipe_wb_free_count_t2_i,
    input  logic [  KN_MTRK_W:0] mem_tagpipe_trk_free_count_t2_i,

    // Memory write allocation and forwarding pin in T4
    output logic                             tagpipe_mem_wr_alloc_t4_o,
    output kn_mem_wr_alloc_t                 tagpipe_mem_wr_alloc_info_t4_o,
    input  logic             [  KN_WB_W-1:0] mem_tagpipe_wb_idx_t4_i,
    input  logic             [KN_MTRK_W-1:0] mem_tagpipe_trk_idx_t4_i,
    output logic                             tagpipe_mem_fwd_pin_t4_o,
    output logic             [  KN_WB_W-1:0] tagpipe_mem_fwd_pin_idx_t4_o,

    // RMW row locks in T2
    output logic [  SET_W-1:0] tagpipe_data_set_t2_o,
    input  logic [KN_WAYS-1:0] data_tagpipe_locked_ways_t2_i,

    // Response FIFO reservation and acknowledgements in T4
    input  logic        [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_rsp_free_i,
    input  logic        [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_ack_free_i,
    input  logic                                      data_tagpipe_merge_wait_i,
    output logic                                      tagpipe_data_rsp_reserve_t4_o,
    output logic                                      tagpipe_data_ack_reserve_t4_o,
    output logic                                      tagpipe_data_ack_t4_o,
    output kn_rsp_ack_t                               tagpipe_data_ack_info_t4_o,

    // Issue to the data banks in T5
    output logic        tagpipe_data_valid_t5_o,
    output kn_data_op_t tagpipe_data_op_t5_o,

    // Replay wake events, fill outcome and MSHR retirement
    input logic                 mshr_tagpipe_retire_i,
    input logic [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_i,
    input logic [KN_LINE_W-1:0] mshr_tagpipe_retire_line_i,
    input logic                 data_tagpipe_merge_done_i,
    input logic [KN_MSHR_W-1:0] data_tagpipe_merge_done_idx_i,
    input logic                 data_tagpipe_merge_err_i,
    input logic                 mem_tagpipe_fill_i,
    input logic                 mem_tagpipe_fill_err_i,
    input logic                 mem_tagpipe_wb_freed_i,
    input logic                 mem_tagpipe_trk_freed_i,
    input logic [KN_LINE_W-1:0] mem_tagpipe_trk_freed_line_i,
    input logic                 data_tagpipe_rmw_done_i,
    input logic [    SET_W-1:0] data_tagpipe_rmw_done_set_i,
    input logic                 data_tagpipe_rsp_freed_i,

    // Maintenance: commit of its operations, way power and tag init
    output logic                        tagpipe_maint_commit_o,
    output logic                        tagpipe_maint_replay_o,
    input  kn_maint_cmd_t               maint_tagpipe_cmd_i,
    input  logic          [KN_WAYS-1:0] maint_tagpipe_alloc_ways_i,
    input  logic          [KN_WAYS-1:0] maint_tagpipe_pwr_down_i,
    input  logic          [KN_WAYS-1:0] maint_tagpipe_way_init_i,
    output logic          [KN_WAYS-1:0] tagpipe_maint_way_init_done_o,

    // Configuration, injection, monitors and errors
    input  logic                         csr_part_wr_i,
    input  logic         [KN_PART_W-1:0] csr_part_wr_idx_i,
    // The regulator fields belong to ingress
    /* verilator lint_off UNUSEDSIGNAL */
    input  kn_part_cfg_t                 csr_part_wr_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         csr_inject_i,
    input  kn_inject_t                   csr_inject_cfg_i,
    output logic                         tagpipe_csr_inject_done_o,
    input  logic                         csr_stat_req_i,
    input  kn_stat_req_t                 csr_stat_req_info_i,
    output logic                         tagpipe_csr_stat_valid_o,
    output logic         [         63:0] tagpipe_csr_stat_data_o,
    output logic                         tagpipe_err_valid_o,
    output kn_err_t                      tagpipe_err_o,
    input  logic                         err_tagpipe_ready_i
);


  localparam int unsigned InitCycles = (NUM_SETS > KN_PARTS) ? NUM_SETS : KN_PARTS;
  localparam int unsigned InitW = $clog2(InitCycles);
  localparam int unsigned QueueCntW = $clog2(KN_REPLAY_DEPTH + 1);
  localparam int unsigned TAG_W = KN_LINE_W - SET_W;
  localparam logic [KN_QUOTA_W-1:0] LinesPerSlice = KN_QUOTA_W'(NUM_SETS * KN_WAYS);
  localparam kn_tp_part_t PartDefault = '{way_mask: '1, quota: LinesPerSlice};

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads the set bits of an operation
  function automatic logic [SET_W-1:0] set_of(input kn_pipe_op_t op);
    return op.line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic same_line(input kn_pipe_op_t a, input kn_pipe_op_t b);
    return kn_op_by_line(a) && kn_op_by_line(b) && (a.line == b.line);
  endfunction

  // Tag and RRIP arrays, T1 and T2
  logic init_q;
  logic [InitW-1:0] init_count_q;
  logic [KN_WAYS-1:0] way_off;
  kn_tp_entry_t [KN_WAYS-1:0] entry_t2;
  kn_tp_copy_t [KN_WAYS-1:0] copy_t2;
  logic [KN_WAYS-1:0] ce_t2;
  logic [KN_WAYS-1:0] ue_t2;
  logic [KN_WAYS-1:0] hit_t2;
  logic [KN_TP_RRIP_W-1:0] rrip_t2;

  assign tagpipe_ingress_init_done_o = !init_q;

  // Pipe registers
  logic t1_valid_q, t2_valid_q, t3_valid_q, t4_valid_q, t5_valid_q;
  kn_pipe_op_t t1_op_q, t2_op_q, t3_op_q, t4_op_q, t5_op_q;
  kn_replay_e t1_cause_q, t2_cause_q, t3_cause_q;
  kn_tp_dec_t dec_t4_q, dec_t5_q, dec_t6_q;
  kn_tp_entry_t [KN_WAYS-1:0] entry_t4_q, entry_t5_q, entry_t6_q;

  kn_tp_dec_t dec_t3;
  // The tag bits above TAG_W are never stored
  /* verilator lint_off UNUSEDSIGNAL */
  kn_tp_entry_t [KN_WAYS-1:0] entry_t3;
  /* verilator lint_on UNUSEDSIGNAL */
  kn_tp_entry_t [KN_WAYS-1:0] entry_t3_kept;

  // The tag RAMs keep only TAG_W tag bits, so the T4 copy drops the rest.
  // Synthesis cannot see through the T4 to T3 forwarding loop that they are
  // always zero, and would keep them in every copy.
  always_comb begin
    entry_t3_kept = entry_t3;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry_t3_kept[way].tag = KN_LINE_W'(entry_t3[way].tag[TAG_W-1:0]);
    end
  end

  logic replay_out_valid;
  kn_pipe_op_t replay_out_op;
  kn_replay_e replay_out_cause;
  logic pick;

  assign pick = ingress_tagpipe_valid_i && !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      t4_valid_q <= 1'b0;
      t5_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= pick;
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
      t4_valid_q <= t3_valid_q;
      t5_valid_q <= t4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_op_q <= ingress_tagpipe_op_i;
    t1_cause_q <= (ingress_tagpipe_replay_pop_i && ingress_tagpipe_op_i.replayed)
        ? replay_out_cause : KN_RPL_NONE;
    t2_op_q <= t1_op_q;
    t2_cause_q <= t1_cause_q;
    t3_op_q <= t2_op_q;
    t3_cause_q <= t2_cause_q;
    t4_op_q <= t3_op_q;
    t5_op_q <= t4_op_q;
    entry_t4_q <= entry_t3_kept;
    entry_t5_q <= entry_t4_q;
    entry_t6_q <= entry_t5_q;
  end

  kn_tp_array #(
      .NUM_SETS(NUM_SETS)
  ) u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_o         (init_q),
      .init_count_o   (init_count_q),
      .pick_i         (pick),
      .pick_set_i     (set_of(ingress_tagpipe_op_i)),
      .set_t1_i       (set_of(t1_op_q)),
      .t3_valid_i     (t3_valid_q),
      .set_t3_i       (set_of(t3_op_q)),
      .t4_valid_i     (t4_valid_q),
      .set_t4_i       (set_of(t4_op_q)),
      .t5_valid_i     (t5_valid_q),
      .set_t5_i       (set_of(t5_op_q)),
      .line_t2_i      (t2_op_q.line),
      .dec_t4_i       (dec_t4_q),
      .entry_t4_i     (entry_t4_q),
      .dec_t5_i       (dec_t5_q),
      .entry_t5_i     (entry_t5_q),
      .dec_t6_i       (dec_t6_q),
      .entry_t6_i     (entry_t6_q),
      .entry_t2_o     (entry_t2),
      .copy_t2_o      (copy_t2),
      .ce_t2_o        (ce_t2),
      .ue_t2_o        (ue_t2),
      .hit_t2_o       (hit_t2),
      .rrip_t2_o      (rrip_t2),
      .pwr_down_i     (maint_tagpipe_pwr_down_i),
      .way_init_i     (maint_tagpipe_way_init_i),
      .way_init_done_o(tagpipe_maint_way_init_done_o),
      .way_off_o      (way_off),
      .inject_i       (csr_inject_i),
      .inject_cfg_i   (csr_inject_cfg_i),
      .inject_done_o  (tagpipe_csr_inject_done_o)
  );

  // Partition row of T1, registered for T2
  kn_tp_part_t part_row_t1;
  kn_tp_part_t part_row_t2_q;

  always_ff @(posedge clk_i) begin
    part_row_t2_q <= part_row_t1;
  end

  // T2 lookups of the neighbouring tables
  assign tagpipe_mshr_set_t1_o  = set_of(t1_op_q);
  assign tagpipe_mshr_line_t2_o = t2_op_q.line;
  assign tagpipe_mem_line_t2_o  = t2_op_q.line;
  assign tagpipe_data_set_t2_o  = set_of(t2_op_q);

  logic queue_match_t2;

  // Order of two operations in the pipe, without ages. A replayed operation
  // was first picked at least five cycles before it re-enters, so it is older
  // than every new operation in the pipe with it. New operations are in pick
  // order, and two replayed ones in the order of the queue's matrix.
  logic [KN_REPLAY_W-1:0] queue_pick_slot;
  logic [3:0][KN_REPLAY_W-1:0] queue_flight_slot;
  logic [KN_REPLAY_DEPTH-1:0][KN_REPLAY_DEPTH-1:0] queue_older;
  logic [1:0] at_quota_t2;
  logic above_quota_t2;
  logic [1:0][1:0] pend_alloc_t2;
  logic [KN_WAYS-1:0] hit_t3_q;

  // Increments of the partition in T4, and in T3 for the case that the
  // operation there makes one. Whether it does is known only from its commit
  // record, so both compares are registered and T3 picks one by the record
  // then in T4. The stash quota is not compared here but in T3 (kn_repl),
  // because a stash hit is charged to the partition of its line.
  logic alloc_t3_t2;
  logic [1:0] alloc_t4_t2;

  assign alloc_t3_t2 = t3_valid_q && kn_op_port(t3_op_q) && (t3_op_q.part == t2_op_q.part);
  assign alloc_t4_t2 = 2'(dec_t4_q.occ_inc && (dec_t4_q.occ_inc_part == t2_op_q.part));
  assign pend_alloc_t2[0] = alloc_t4_t2;
  assign pend_alloc_t2[1] = alloc_t4_t2 + 2'(alloc_t3_t2);

  // Ways a victim may come from, found in T2 so that T3 only removes the way
  // that the operation then in T4 allocates
  logic [KN_WAYS-1:0] pending_t2;

  always_comb begin
    pending_t2 = mshr_tagpipe_pending_ways_t2_i;
    if (t4_valid_q && (t4_op_q.line[SET_W-1:0] == t2_op_q.line[SET_W-1:0])
        && dec_t4_q.mshr_alloc && !dec_t4_q.alloc.no_alloc) begin
      pending_t2[dec_t4_q.alloc.way] = 1'b1;
    end
  end

  // Uncorrectable ways of pending lines are rebuilt in T2 from their MSHR,
  // one way per pass and the lowest first, so that the MSHR returns a single
  // record. A fill invalidation checks only its own way. The MSHR holds the
  // entries of the ways named here until the rebuilt way is written in T4.
  logic [KN_WAYS-1:0] checked_t2;
  logic [KN_WAYS-1:0] rebuild_t2;
  kn_tp_entry_t [KN_WAYS-1:0] rebuilt_t2;
  logic [KN_WAYS-1:0] rebuilt_hit_t2;
  logic repair_hit_t2;

  always_comb begin
    checked_t2 = '1;
    if (t2_op_q.op == KN_OP_FILL_INVAL) begin
      checked_t2 = '0;
      checked_t2[t2_op_q.way] = 1'b1;
    end
  end

  assign tagpipe_mshr_repair_ways_t2_o = t2_valid_q ? (ue_t2 & checked_t2) : '0;
  assign repair_hit_t2 = mshr_tagpipe_repair_info_t2_i.line == t2_op_q.line;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      rebuild_t2[way] = mshr_tagpipe_repair_t2_i
          && (mshr_tagpipe_repair_info_t2_i.way == KN_WAY_W'(way));
      rebuilt_t2[way] = entry_t2[way];
      if (rebuild_t2[way]) begin
        rebuilt_t2[way] = '0;
        rebuilt_t2[way].valid = 1'b1;
        rebuilt_t2[way].dirty = 1'b1;
        rebuilt_t2[way].stash = mshr_tagpipe_repair_info_t2_i.stash;
        rebuilt_t2[way].part = mshr_tagpipe_repair_info_t2_i.part;
        rebuilt_t2[way].tag = mshr_tagpipe_repair_info_t2_i.line >> SET_W;
      end
      rebuilt_hit_t2[way] = rebuild_t2[way] && repair_hit_t2;
    end
  end

  // The rebuilt way followed to T4, where its write releases the MSHR hold.
  // A pass held by the event FIFO writes nothing and releases nothing.
  logic [KN_WAYS-1:0] rebuilt_t3_q;
  logic [KN_WAYS-1:0] rebuild_t4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_t4_q <= '0;
    end else begin
      rebuild_t4_q <= t3_valid_q ? rebuilt_t3_q : '0;
    end
  end

  assign tagpipe_mshr_repair_done_t4_o = (rebuild_t4_q & dec_t4_q.tag_we) != '0;

  // Decision parts of T2, with the commits that will be in T5 and T6 when
  // the operation is in T3
  logic [KN_MSHR_W-1:0] mshr_idx_t5;
  logic same_set_t3_t2;
  logic behind_older_t2;
  logic older_t4_t2;
  logic same_line_t4_t2;
  kn_tp_prep_t prep_t2;

  assign behind_older_t2 = (t1_valid_q && t1_op_q.replayed && same_line(
      t1_op_q, t2_op_q
  ) && (!t2_op_q.replayed || queue_older[queue_flight_slot[1]][queue_flight_slot[0]])) ||
      (pick && ingress_tagpipe_op_i.replayed && same_line(
      ingress_tagpipe_op_i, t2_op_q
  ) && (!t2_op_q.replayed || queue_older[queue_flight_slot[1]][queue_pick_slot]));
  assign older_t4_t2 = !t2_op_q.replayed
      || (t4_op_q.replayed && queue_older[queue_flight_slot[1]][queue_flight_slot[3]]);
  assign same_line_t4_t2 = t4_valid_q && same_line(t4_op_q, t2_op_q);
  assign same_set_t3_t2 = t3_valid_q && (set_of(t3_op_q) == set_of(t2_op_q));

  kn_tp_prep #(
      .NUM_SETS(NUM_SETS)
  ) u_prep (
      .op_i                (t2_op_q),
      .maint_cmd_i         (maint_tagpipe_cmd_i),
      .entry_i             (rebuilt_t2),
      .way_off_i           (way_off),
      .t4_valid_i          (t4_valid_q),
      .op_t4_i             (t4_op_q),
      .dec_t4_i            (dec_t4_q),
      .mshr_idx_t4_i       (mshr_idx_t5),
      .t5_valid_i          (t5_valid_q),
      .op_t5_i             (t5_op_q),
      .dec_t5_i            (dec_t5_q),
      .queue_match_i       (queue_match_t2),
      .behind_older_i      (behind_older_t2),
      .older_t4_i          (older_t4_t2),
      .mshr_hit_i          (mshr_tagpipe_hit_t2_i),
      .mshr_idx_i          (mshr_tagpipe_idx_t2_i),
      .mshr_no_alloc_i     (mshr_tagpipe_no_alloc_t2_i),
      .mshr_wr_reserved_i  (mshr_tagpipe_wr_reserved_t2_i),
      .mshr_merging_i      (mshr_tagpipe_merging_t2_i),
      .mshr_sec_full_i     (mshr_tagpipe_sec_full_t2_i),
      .mshr_sec_count_i    (mshr_tagpipe_sec_count_t2_i),
      .mem_wb_hit_i        (mem_tagpipe_wb_hit_t2_i),
      .mem_wb_fwd_i        (mem_tagpipe_wb_fwd_t2_i),
      .mem_trk_hit_i       (mem_tagpipe_trk_hit_t2_i),
      .mem_wb_free_count_i (mem_tagpipe_wb_free_count_t2_i),
      .mem_trk_free_count_i(mem_tagpipe_trk_free_count_t2_i),
      .locked_i            (data_tagpipe_locked_ways_t2_i),
      .prep_o              (prep_t2)
  );

  // Uncorrectable pending ways left for a later pass. Such a pass replays
  // and carries only the rebuilt way's error into T3, so the ways left over
  // are never invalidated, picked or hit, and the ways outside pending lines
  // are invalidated by the later passes, the last of which also answers the
  // operation. Those lost ways go one per pass as well, lowest first, because
  // a commit lowers the occupancy of one lost way only.
  logic repair_left_t2;
  logic [KN_WAYS-1:0] lost_t2;
  logic [KN_WAYS-1:0] lost_later_t2;
  logic [KN_WAYS-1:0] ue_kept_t2;

  assign repair_left_t2 = (ue_t2 & checked_t2 & pending_t2 & ~rebuild_t2) != '0;
  assign lost_t2 = ue_t2 & checked_t2 & ~pending_t2;
  assign lost_later_t2 = lost_t2 & (lost_t2 - 1'b1);

  always_comb begin
    if (repair_left_t2) begin
      ue_kept_t2 = ue_t2 & rebuild_t2;
    end else begin
      ue_kept_t2 = ue_t2 & ~lost_later_t2;
    end
  end

  // Copy of the counted fields of the lowest lost way, the only way that T3
  // can invalidate
  logic [KN_WAYS-1:0] lost_first_t2;
  kn_tp_copy_t lost_copy_t2;

  assign lost_first_t2 = lost_t2 & ~lost_later_t2;

  always_comb begin
    lost_copy_t2 = '0;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (lost_first_t2[way]) begin
        lost_copy_t2 = kn_tp_copy_t'(lost_copy_t2 | copy_t2[way]);
      end
    end
  end

  // T2 to T3
  kn_tp_entry_t [KN_WAYS-1:0] entry_t3_q;
  logic [KN_WAYS-1:0] rebuilt_hit_t3_q;
  logic [KN_WAYS-1:0] ce_t3_q;
  logic [KN_WAYS-1:0] ue_t3_q;
  logic repair_left_t3_q;
  kn_tp_copy_t lost_copy_t3_q;
  logic [KN_TP_RRIP_W-1:0] rrip_t3_q;
  // The quotas are compared in T2, T3 reads only the mask (the checker reads
  // the quota)
  /* verilator lint_off UNUSEDSIGNAL */
  kn_tp_part_t part_row_t3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] at_quota_t3_q;
  logic above_quota_t3_q;
  logic older_ahead_t4_q;
  logic same_line_t4_q;
  logic same_set_t4_q;
  logic [KN_WAYS-1:0] pending_t3_q;
  logic [KN_WAYS-1:0] way_off_t3_q;
  logic [KN_WAYS-1:0] victim_ways_t3_q;
  logic [KN_WAYS-1:0] blocked_ways_t3_q;
  logic [KN_WB_W-1:0] mem_fwd_idx_t3_q;
  kn_tp_prep_t prep_t3_q;

  always_ff @(posedge clk_i) begin
    entry_t3_q <= rebuilt_t2;
    rebuilt_t3_q <= rebuild_t2;
    rebuilt_hit_t3_q <= rebuilt_hit_t2;
    ce_t3_q <= ce_t2;
    ue_t3_q <= ue_kept_t2;
    repair_left_t3_q <= repair_left_t2 || (lost_later_t2 != '0);
    lost_copy_t3_q <= lost_copy_t2;
    hit_t3_q <= hit_t2;
    rrip_t3_q <= rrip_t2;
    part_row_t3_q <= part_row_t2_q;
    at_quota_t3_q <= at_quota_t2;
    above_quota_t3_q <= above_quota_t2;
    older_ahead_t4_q <= !t2_op_q.replayed
        || (t3_op_q.replayed && queue_older[queue_flight_slot[1]][queue_flight_slot[2]]);
    same_line_t4_q <= t3_valid_q && same_line(t3_op_q, t2_op_q);
    same_set_t4_q <= same_set_t3_t2;
    pending_t3_q <= pending_t2;
    way_off_t3_q <= way_off;
    victim_ways_t3_q <= maint_tagpipe_alloc_ways_i & ~way_off & ~pending_t2;
    blocked_ways_t3_q <= way_off | pending_t2;
    mem_fwd_idx_t3_q <= mem_tagpipe_wb_fwd_idx_t2_i;
    prep_t3_q <= prep_t2;
  end

  // Quota flag picked by the increment of the operation now in T4
  logic at_quota_t3;

  assign at_quota_t3 = at_quota_t3_q[dec_t4_q.occ_inc];

  // T3: correction by the commit in T4, then the decision with victim choice
  // and exclusive check
  kn_tp_entry_t [KN_WAYS-1:0] repl_entry;
  logic [KN_TP_RRIP_W-1:0] repl_rrip;
  logic [KN_WAYS-1:0] repl_pending;
  logic repl_alloc;
  logic repl_evict;
  logic [KN_WAY_W-1:0] repl_way;
  logic [KN_TP_RRIP_W-1:0] repl_rrip_new;
  logic [KN_WAYS-1:0][KN_PART_W-1:0] stash_way_part_t3;
  logic [KN_PARTS-1:0] stash_full_t3;
  logic excl_ok_t3;
  logic mon_busy_t3;
  logic mon_pair_busy_t3;
  // Monitor state, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KN_EXCL_MONS-1:0] mon_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic err_full_t3;
  logic [KN_WAYS-1:0] set_tag_we_t4_q;
  logic set_rrip_we_t4_q;
  logic [KN_WAYS-1:0] set_alloc_way_t4_q;
  logic [KN_RSV_NUM-1:0] rsv_valid_q;
  logic [KN_RSV_NUM-1:0][KN_REPLAY_W-1:0] rsv_slot_q;

  logic [KN_WAYS-1:0] corr_ce;
  logic [KN_WAYS-1:0] corr_ue;
  logic [KN_WAYS-1:0] corr_hit;
  logic [KN_WAYS-1:0] corr_pending;
  logic [KN_WAYS-1:0] corr_ue_lost;
  logic corr_mshr_hit;
  logic [KN_MSHR_W-1:0] corr_mshr_idx;
  logic corr_mshr_no_alloc;
  logic corr_mshr_wr_reserved;
  logic corr_mshr_merging;
  logic corr_sec_full;
  logic corr_wb_hit;
  logic corr_trk_hit;
  logic corr_fwd;
  logic [KN_WAYS-1:0] corr_locked;
  logic corr_order_replay;
  logic corr_maint_in_scope;
  logic corr_mshr_avail;
  logic corr_wb_avail;
  logic corr_trk_avail;
  logic corr_rsp_avail;
  logic corr_ack_avail;

  kn_tp_correct #(
      .NUM_SETS(NUM_SETS)
  ) u_correct (
      .op_i               (t3_op_q),
      .last_cause_i       (t3_cause_q),
      .entry_i            (entry_t3_q),
      .ce_i               (ce_t3_q),
      .ue_i               (ue_t3_q),
      .hit_i              (hit_t3_q),
      .rrip_i             (rrip_t3_q),
      .prep_i             (prep_t3_q),
      .older_ahead_t4_i   (older_ahead_t4_q),
      .same_line_t4_i     (same_line_t4_q),
      .same_set_t4_i      (same_set_t4_q),
      .tag_we_t4_i        (set_tag_we_t4_q),
      .rrip_we_t4_i       (set_rrip_we_t4_q),
      .alloc_way_t4_i     (set_alloc_way_t4_q),
      .dec_t4_i           (dec_t4_q),
      .entry_t4_i         (entry_t4_q),
      .mshr_alloc_idx_t4_i(mshr_tagpipe_alloc_idx_t4_i),
      .pending_ways_i     (pending_t3_q),
      .rebuilt_i          (rebuilt_t3_q),
      .rebuilt_hit_i      (rebuilt_hit_t3_q),
      .mshr_free_count_i  (mshr_tagpipe_free_count_t2_i),
      .rsp_free_i         (data_tagpipe_rsp_free_i),
      .ack_free_i         (data_tagpipe_ack_free_i),
      .merge_wait_i       (data_tagpipe_merge_wait_i),
      .rsv_valid_i        (rsv_valid_q),
      .rsv_slot_i         (rsv_slot_q),
      .own_slot_i         (queue_flight_slot[2]),
      .way_off_i          (way_off_t3_q),
      .entry_o            (repl_entry),
      .ce_o               (corr_ce),
      .ue_o               (corr_ue),
      .hit_o              (corr_hit),
      .pending_o          (corr_pending),
      .pending_t4_o       (repl_pending),
      .ue_lost_o          (corr_ue_lost),
      .rrip_o             (repl_rrip),
      .mshr_hit_o         (corr_mshr_hit),
      .mshr_idx_o         (corr_mshr_idx),
      .mshr_no_alloc_o    (corr_mshr_no_alloc),
      .mshr_wr_reserved_o (corr_mshr_wr_reserved),
      .mshr_merging_o     (corr_mshr_merging),
      .sec_full_o         (corr_sec_full),
      .wb_hit_o           (corr_wb_hit),
      .trk_hit_o          (corr_trk_hit),
      .fwd_o              (corr_fwd),
      .locked_o           (corr_locked),
      .order_replay_o     (corr_order_replay),
      .maint_in_scope_o   (corr_maint_in_scope),
      .mshr_avail_o       (corr_mshr_avail),
      .wb_avail_o         (corr_wb_avail),
      .trk_avail_o        (corr_trk_avail),
      .rsp_avail_o        (corr_rsp_avail),
      .ack_avail_o        (corr_ack_avail)
  );

  kn_tp_decide #(
      .NUM_SETS(NUM_SETS)
  ) u_decide (
      .valid_i           (t3_valid_q),
      .op_i              (t3_op_q),
      .prep_i            (prep_t3_q),
      .stash_full_i      (stash_full_t3),
      .stash_way_part_i  (stash_way_part_t3),
      .entry_i           (repl_entry),
      .ce_i              (corr_ce),
      .ue_i              (corr_ue),
      .hit_i             (corr_hit),
      .pending_i         (corr_pending),
      .ue_lost_i         (corr_ue_lost),
      .repair_left_i     (repair_left_t3_q),
      .lost_copy_i       (lost_copy_t3_q),
      .rrip_i            (repl_rrip),
      .mshr_hit_i        (corr_mshr_hit),
      .mshr_idx_i        (corr_mshr_idx),
      .mshr_no_alloc_i   (corr_mshr_no_alloc),
      .mshr_wr_reserved_i(corr_mshr_wr_reserved),
      .mshr_merging_i    (corr_mshr_merging),
      .sec_full_i        (corr_sec_full),
      .trk_hit_i         (corr_trk_hit),
      .wb_hit_i          (corr_wb_hit),
      .fwd_i             (corr_fwd),
      .fwd_idx_i         (mem_fwd_idx_t3_q),
      .locked_i          (corr_locked),
      .order_replay_i    (corr_order_replay),
      .maint_in_scope_i  (corr_maint_in_scope),
      .mshr_avail_i      (corr_mshr_avail),
      .wb_avail_i        (corr_wb_avail),
      .trk_avail_i       (corr_trk_avail),
      .rsp_avail_i       (corr_rsp_avail),
      .ack_avail_i       (corr_ack_avail),
      .excl_ok_i         (excl_ok_t3),
      .way_off_i         (way_off_t3_q),
      .err_full_i        (err_full_t3),
      .mon_busy_i        (mon_busy_t3),
      .excl_pair_busy_i  (mon_pair_busy_t3),
      .repl_alloc_i      (repl_alloc),
      .repl_evict_i      (repl_evict),
      .repl_way_i        (repl_way),
      .repl_rrip_i       (repl_rrip_new),
      .dec_o             (dec_t3),
      .entry_o           (entry_t3)
  );

  kn_atomic u_atomic (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_t2_i        (t2_op_q.line),
      .by_line_t2_i     (kn_op_by_line(t2_op_q)),
      .port_t2_i        (t2_op_q.port),
      .id_t2_i          (t2_op_q.axi_id),
      .same_line_t4_t2_i(same_line_t4_t2),
      .line_t3_i        (t3_op_q.line),
      .by_line_t3_i     (kn_op_by_line(t3_op_q)),
      .port_t3_i        (t3_op_q.port),
      .id_t3_i          (t3_op_q.axi_id),
      .same_line_t4_i   (same_line_t4_q),
      .excl_ok_t3_o     (excl_ok_t3),
      .busy_t3_o        (mon_busy_t3),
      .pair_busy_t3_o   (mon_pair_busy_t3),
      .set_t4_i         (dec_t4_q.mon_set),
      .clear_t4_i       (dec_t4_q.mon_clear),
      .line_t4_i        (t4_op_q.line),
      .port_t4_i        (t4_op_q.port),
      .id_t4_i          (t4_op_q.axi_id),
      .alloc_t4_i       (dec_t4_q.mshr_alloc),
      .alloc_idx_t4_i   (mshr_tagpipe_alloc_idx_t4_i),
      .alloc_set_t4_i   (dec_t4_q.mon_defer_set),
      .alloc_clear_t4_i (dec_t4_q.mon_defer_clear),
      .append_t4_i      (dec_t4_q.mshr_append),
      .append_idx_t4_i  (dec_t4_q.mshr_idx),
      .append_clear_t4_i(dec_t4_q.mon_defer_clear),
      .merge_done_i     (data_tagpipe_merge_done_i),
      .merge_done_idx_i (data_tagpipe_merge_done_idx_i),
      .merge_err_i      (data_tagpipe_merge_err_i),
      .retire_i         (mshr_tagpipe_retire_i),
      .retire_idx_i     (mshr_tagpipe_retire_idx_i),
      .retire_line_i    (mshr_tagpipe_retire_line_i),
      .valid_o          (mon_valid)
  );

  // Partition of every way in T3 for the stash quota flags. We select it
  // from the registered entries like kn_tp_correct does, so that the 64:1
  // selects of kn_tp_decide do not load the corrected entries of the victim
  // choice.
  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      stash_way_part_t3[way] = set_tag_we_t4_q[way] ? entry_t4_q[way].part : entry_t3_q[way].part;
    end
  end

  // Partition table, counters and victim choice
  logic repl_stat_valid;
  logic [63:0] repl_stat_data;
  logic part_wr;
  logic [KN_PART_W-1:0] part_wr_idx;
  kn_tp_part_t part_wr_row;
  logic [KN_QUOTA_W-1:0] part_wr_stash_quota;

  always_comb begin
    part_wr = csr_part_wr_i;
    part_wr_idx = csr_part_wr_idx_i;
    part_wr_row = '{way_mask: csr_part_wr_cfg_i.way_mask, quota: csr_part_wr_cfg_i.quota};
    part_wr_stash_quota = csr_part_wr_cfg_i.stash_quota;
    if (init_q) begin
      part_wr = {1'b0, init_count_q} < (InitW + 1)'(KN_PARTS);
      part_wr_idx = KN_PART_W'(init_count_q);
      part_wr_row = PartDefault;
      part_wr_stash_quota = LinesPerSlice;
    end
  end

  kn_repl u_repl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .part_wr_i            (part_wr),
      .part_wr_idx_i        (part_wr_idx),
      .part_wr_row_i        (part_wr_row),
      .part_wr_stash_quota_i(part_wr_stash_quota),
      .part_rd_i            (pick),
      .part_rd_idx_i        (ingress_tagpipe_op_i.part),
      .part_rd_row_t1_o     (part_row_t1),
      .quota_t2_i           (part_row_t2_q.quota),
      .pend_alloc_t2_i      (pend_alloc_t2),
      .at_quota_t2_o        (at_quota_t2),
      .above_quota_t2_o     (above_quota_t2),
      .entry_t3_i           (entry_t3_q),
      .entry_t4_i           (entry_t4_q),
      .tag_we_t4_i          (set_tag_we_t4_q),
      .way_off_t3_i         (way_off_t3_q),
      .rrip_t3_i            (rrip_t3_q),
      .rrip_we_t4_i         (set_rrip_we_t4_q),
      .rrip_t4_i            (dec_t4_q.rrip),
      .part_t3_i            (t3_op_q.part),
      .way_mask_t3_i        (part_row_t3_q.way_mask),
      .alloc_ways_i         (victim_ways_t3_q),
      .pwr_down_i           (blocked_ways_t3_q),
      .pending_t3_i         (repl_pending),
      .at_quota_t3_i        (at_quota_t3),
      .above_quota_t3_i     (above_quota_t3_q),
      .need_clean_t3_i      (prep_t3_q.write || prep_t3_q.atomic),
      .insert_rrpv_t3_i     (prep_t3_q.insert_rrpv),
      .alloc_t3_o           (repl_alloc),
      .evict_t3_o           (repl_evict),
      .way_t3_o             (repl_way),
      .rrip_t3_o            (repl_rrip_new),
      .stash_full_t3_o      (stash_full_t3),
      .occ_inc_t4_i         (dec_t4_q.occ_inc),
      .occ_inc_part_t4_i    (dec_t4_q.occ_inc_part),
      .occ_dec0_t4_i        (dec_t4_q.occ_dec0),
      .occ_dec0_part_t4_i   (dec_t4_q.occ_dec0_part),
      .occ_dec1_t4_i        (dec_t4_q.occ_dec1),
      .occ_dec1_part_t4_i   (dec_t4_q.occ_dec1_part),
      .stash_inc_t4_i       (dec_t4_q.stash_inc),
      .stash_inc_part_t4_i  (dec_t4_q.stash_inc_part),
      .stash_dec0_t4_i      (dec_t4_q.stash_dec0),
      .stash_dec0_part_t4_i (dec_t4_q.stash_dec0_part),
      .stash_dec1_t4_i      (dec_t4_q.stash_dec1),
      .stash_dec1_part_t4_i (dec_t4_q.stash_dec1_part),
      .hit_t4_i             (dec_t4_q.count_hit),
      .miss_t4_i            (dec_t4_q.count_miss),
      .count_part_t4_i      (t4_op_q.part),
      .stat_req_i           (csr_stat_req_i),
      .stat_req_info_i      (csr_stat_req_info_i),
      .stat_valid_o         (repl_stat_valid),
      .stat_data_o          (repl_stat_data)
  );

  // Replay queue
  logic [QueueCntW-1:0] queue_free;
  logic [KN_RSV_NUM-1:0] queue_rsv_valid;
  logic [KN_RSV_NUM-1:0][KN_REPLAY_W-1:0] queue_rsv_slot;
  kn_tp_replay_t replay_push;
  logic [31:0] queue_backstop_count;

  always_comb begin
    replay_push.op = t4_op_q;
    replay_push.op.replayed = 1'b1;
    replay_push.cause = dec_t4_q.cause;
  end

  kn_replay_q #(
      .NUM_SETS(NUM_SETS)
  ) u_replay_q (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (dec_t4_q.replay),
      .push_entry_i        (replay_push),
      .out_valid_o         (replay_out_valid),
      .out_op_o            (replay_out_op),
      .out_cause_o         (replay_out_cause),
      .pop_i               (ingress_tagpipe_replay_pop_i),
      .lookup_by_line_t2_i (t2_valid_q && kn_op_by_line(t2_op_q)),
      .lookup_line_t2_i    (t2_op_q.line),
      .lookup_age_t2_i     (t2_op_q.age),
      .lookup_match_t2_o   (queue_match_t2),
      .free_count_o        (queue_free),
      .rsv_valid_o         (queue_rsv_valid),
      .rsv_slot_o          (queue_rsv_slot),
      .pick_slot_o         (queue_pick_slot),
      .flight_slot_o       (queue_flight_slot),
      .older_o             (queue_older),
      .mshr_free_count_i   (mshr_tagpipe_free_count_t2_i),
      .mem_wb_free_count_i (mem_tagpipe_wb_free_count_t2_i),
      .mem_trk_free_count_i(mem_tagpipe_trk_free_count_t2_i),
      .data_rsp_free_i     (data_tagpipe_rsp_free_i),
      .data_ack_free_i     (data_tagpipe_ack_free_i),
      .data_merge_wait_i   (data_tagpipe_merge_wait_i),
      .mshr_retire_i       (mshr_tagpipe_retire_i),
      .mshr_retire_line_i  (mshr_tagpipe_retire_line_i),
      .mem_fill_i          (mem_tagpipe_fill_i),
      .mem_fill_err_i      (mem_tagpipe_fill_err_i),
      .data_merge_done_i   (data_tagpipe_merge_done_i),
      .data_merge_err_i    (data_tagpipe_merge_err_i),
      .mem_wb_freed_i      (mem_tagpipe_wb_freed_i),
      .mem_trk_freed_i     (mem_tagpipe_trk_freed_i),
      .mem_trk_freed_line_i(mem_tagpipe_trk_freed_line_i),
      .data_rmw_done_i     (data_tagpipe_rmw_done_i),
      .data_rmw_done_set_i (data_tagpipe_rmw_done_set_i),
      .data_rsp_freed_i    (data_tagpipe_rsp_freed_i),
      .backstop_count_o    (queue_backstop_count)
  );

  // Status answers: the partition monitors from kn_repl, the slice-wide
  // backstop count from the replay queue
  logic stat_backstop_q;
  logic [31:0] stat_backstop_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_backstop_q <= 1'b0;
    end else begin
      stat_backstop_q <= csr_stat_req_i && (csr_stat_req_info_i.kind == KN_STAT_SLICE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_stat_req_i) begin
      stat_backstop_data_q <= queue_backstop_count;
    end
  end

  assign tagpipe_csr_stat_valid_o = repl_stat_valid || stat_backstop_q;
  assign tagpipe_csr_stat_data_o = stat_backstop_q ? 64'(stat_backstop_data_q) : repl_stat_data;

  assign tagpipe_ingress_replay_valid_o = replay_out_valid;
  assign tagpipe_ingress_replay_op_o = replay_out_op;

  // Admission: a free queue entry for every operation that may still replay
  /* verilator lint_off UNUSEDSIGNAL */
  // Reads the op code only
  function automatic logic may_replay(input logic valid, input kn_pipe_op_t op);
    return valid && (op.op != KN_OP_NOP) && (op.op != KN_OP_FILL_INVAL);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0] in_flight;

  assign in_flight = 3'(may_replay(
      t1_valid_q, t1_op_q
  )) + 3'(may_replay(
      t2_valid_q, t2_op_q
  )) + 3'(may_replay(
      t3_valid_q, t3_op_q
  )) + 3'(may_replay(
      t4_valid_q, t4_op_q
  ));
  assign tagpipe_ingress_admit_o = !init_q && (queue_free > QueueCntW'(in_flight));

  // Reservations of the oldest waiters, registered for T3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= '0;
      rsv_slot_q  <= '0;
    end else begin
      rsv_valid_q <= queue_rsv_valid;
      rsv_slot_q  <= queue_rsv_slot;
    end
  end

  // T3 to T4 to T5 to T6 records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_t4_q <= '0;
      dec_t5_q <= '0;
      dec_t6_q <= '0;
    end else begin
      dec_t4_q <= t3_valid_q ? dec_t3 : '0;
      dec_t5_q <= dec_t4_q;
      dec_t5_q.mshr_idx <= mshr_idx_t5;
      dec_t6_q <= dec_t5_q;
    end
  end

  assign mshr_idx_t5 = dec_t4_q.mshr_alloc ? mshr_tagpipe_alloc_idx_t4_i : dec_t4_q.mshr_idx;

  // Tag, RRIP and pending-way writes of the operation entering T4 to the set
  // of the one entering T3, so that T3 selects its corrections from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_tag_we_t4_q <= '0;
      set_rrip_we_t4_q <= 1'b0;
      set_alloc_way_t4_q <= '0;
    end else begin
      set_tag_we_t4_q <= same_set_t3_t2 ? dec_t3.tag_we : '0;
      set_rrip_we_t4_q <= same_set_t3_t2 && dec_t3.rrip_we;
      set_alloc_way_t4_q <= (same_set_t3_t2 && dec_t3.mshr_alloc && !dec_t3.alloc.no_alloc)
          ? (KN_WAYS'(1) << dec_t3.alloc.way) : '0;
    end
  end

  // T4 commit and T5 issue
  kn_tp_commit #(
      .NUM_SETS(NUM_SETS)
  ) u_commit (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .op_t4_i               (t4_op_q),
      .dec_t4_i              (dec_t4_q),
      .entry_t4_i            (entry_t4_q),
      .mshr_alloc_t4_o       (tagpipe_mshr_alloc_t4_o),
      .mshr_alloc_info_t4_o  (tagpipe_mshr_alloc_info_t4_o),
      .mshr_append_t4_o      (tagpipe_mshr_append_t4_o),
      .mshr_append_idx_t4_o  (tagpipe_mshr_append_idx_t4_o),
      .mshr_sec_t4_o         (tagpipe_mshr_sec_t4_o),
      .mshr_inval_done_t4_o  (tagpipe_mshr_inval_done_t4_o),
      .mshr_inval_idx_t4_o   (tagpipe_mshr_inval_idx_t4_o),
      .mem_wr_alloc_t4_o     (tagpipe_mem_wr_alloc_t4_o),
      .mem_wr_alloc_info_t4_o(tagpipe_mem_wr_alloc_info_t4_o),
      .mem_wb_idx_t4_i       (mem_tagpipe_wb_idx_t4_i),
      .mem_trk_idx_t4_i      (mem_tagpipe_trk_idx_t4_i),
      .mem_fwd_pin_t4_o      (tagpipe_mem_fwd_pin_t4_o),
      .mem_fwd_pin_idx_t4_o  (tagpipe_mem_fwd_pin_idx_t4_o),
      .data_rsp_reserve_t4_o (tagpipe_data_rsp_reserve_t4_o),
      .data_ack_reserve_t4_o (tagpipe_data_ack_reserve_t4_o),
      .data_ack_t4_o         (tagpipe_data_ack_t4_o),
      .data_ack_info_t4_o    (tagpipe_data_ack_info_t4_o),
      .ingress_wdb_free_o    (tagpipe_ingress_wdb_free_o),
      .ingress_wdb_free_idx_o(tagpipe_ingress_wdb_free_idx_o),
      .ingress_miss_alloc_o  (tagpipe_ingress_miss_alloc_o),
      .ingress_miss_part_o   (tagpipe_ingress_miss_part_o),
      .maint_commit_o        (tagpipe_maint_commit_o),
      .maint_replay_o        (tagpipe_maint_replay_o),
      .data_valid_t5_o       (tagpipe_data_valid_t5_o),
      .data_op_t5_o          (tagpipe_data_op_t5_o)
  );

  // Tag error events

  kn_tp_errors #(
      .NUM_SETS(NUM_SETS)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .set_t4_i   (set_of(t4_op_q)),
      .line_t4_i  (kn_op_by_line(t4_op_q) ? t4_op_q.line : KN_LINE_W'(set_of(t4_op_q))),
      .ce_t4_i    (dec_t4_q.err_ce),
      .ue_t4_i    (dec_t4_q.err_ue),
      .full_t3_o  (err_full_t3),
      .err_valid_o(tagpipe_err_valid_o),
      .err_o      (tagpipe_err_o),
      .err_ready_i(err_tagpipe_ready_i)
  );

endmodule
