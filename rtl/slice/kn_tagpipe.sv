// Slice tag pipeline, five stages with one operation per cycle. T1 reads
// and checks the sixteen tag ways, T2 forwards older tag writes and looks up
// the neighbouring tables, T3 decides (kn_tp_decide), T4 commits and T5
// issues to the data banks. Hazards never stall the pipe; the operation is
// replayed through kn_replay_q instead.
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

    // MSHR lookup in T2 (state at the start of the cycle)
    output logic           [KN_LINE_W-1:0] tagpipe_mshr_line_t2_o,
    input  logic                           mshr_tagpipe_hit_t2_i,
    input  logic           [KN_MSHR_W-1:0] mshr_tagpipe_idx_t2_i,
    input  logic                           mshr_tagpipe_no_alloc_t2_i,
    input  logic                           mshr_tagpipe_wr_reserved_t2_i,
    input  logic                           mshr_tagpipe_merging_t2_i,
    input  logic                           mshr_tagpipe_sec_full_t2_i,
    input  logic           [   KN_SEC_W:0] mshr_tagpipe_sec_count_t2_i,
    input  logic           [  KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2_i,
    input  kn_mshr_alloc_t [  KN_WAYS-1:0] mshr_tagpipe_pending_info_t2_i,
    input  logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t2_i,

    // MSHR commit in T4
    output logic                           tagpipe_mshr_alloc_t4_o,
    output kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_o,
    output logic                           tagpipe_mshr_append_t4_o,
    output logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_o,
    output kn_sec_t                        tagpipe_mshr_sec_t4_o,
    input  logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_i,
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

    // Replay wake events
    input logic                 mshr_tagpipe_retire_i,
    // Replays wait on lines and sets, not on entry indices
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [KN_LINE_W-1:0] mshr_tagpipe_retire_line_i,
    input logic                 mem_tagpipe_fill_i,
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


  localparam int unsigned TAG_W = KN_LINE_W - SET_W;
  localparam int unsigned CODE_W = TAG_W + KN_TP_STATE_W + kn_secded_pkg::secded_check_w(
      TAG_W + KN_TP_STATE_W
  );
  localparam int unsigned InitCycles = (NUM_SETS > KN_PARTS) ? NUM_SETS : KN_PARTS;
  localparam int unsigned InitW = $clog2(InitCycles);
  localparam int unsigned QueueCntW = $clog2(KN_REPLAY_DEPTH + 1);
  localparam logic [KN_QUOTA_W-1:0] LinesPerSlice = KN_QUOTA_W'(NUM_SETS * KN_WAYS);
  localparam kn_tp_part_t PartDefault = '{
      way_mask: '1,
      quota: LinesPerSlice,
      stash_quota: LinesPerSlice
  };

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads the set bits of an operation
  function automatic logic [SET_W-1:0] set_of(input kn_pipe_op_t op);
    return op.line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic same_line(input kn_pipe_op_t a, input kn_pipe_op_t b);
    return kn_op_by_line(a) && kn_op_by_line(b) && (a.line == b.line);
  endfunction

  // Initialization of tags and partition table
  logic init_q;
  logic [InitW-1:0] init_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_count_q <= '0;
    end else if (init_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == InitW'(InitCycles - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign tagpipe_ingress_init_done_o = !init_q;

  // Way initialization walk
  logic [KN_WAYS-1:0] way_init_prev_q;
  logic [KN_WAYS-1:0] way_init_req_q;
  logic [KN_WAYS-1:0] way_busy_q;
  logic [SET_W-1:0] walk_set_q;
  logic walk_last;

  assign walk_last = walk_set_q == SET_W'(NUM_SETS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_init_prev_q <= '0;
      way_init_req_q <= '0;
      way_busy_q <= '0;
      walk_set_q <= '0;
    end else begin
      way_init_prev_q <= maint_tagpipe_way_init_i;
      if (way_busy_q == '0) begin
        way_busy_q <= way_init_req_q;
        way_init_req_q <= maint_tagpipe_way_init_i & ~way_init_prev_q;
        walk_set_q <= '0;
      end else begin
        way_init_req_q <= way_init_req_q | (maint_tagpipe_way_init_i & ~way_init_prev_q);
        walk_set_q <= walk_set_q + 1'b1;
        if (walk_last) begin
          way_busy_q <= '0;
        end
      end
    end
  end

  assign tagpipe_maint_way_init_done_o = walk_last ? way_busy_q : '0;

  // Pipe registers
  logic t1_valid_q, t2_valid_q, t3_valid_q, t4_valid_q, t5_valid_q;
  kn_pipe_op_t t1_op_q, t2_op_q, t3_op_q, t4_op_q, t5_op_q;
  kn_replay_e t1_cause_q, t2_cause_q, t3_cause_q, t4_cause_q;
  kn_tp_dec_t dec_t4_q, dec_t5_q, dec_t6_q;
  kn_tp_entry_t [KN_WAYS-1:0] entry_t4_q, entry_t5_q, entry_t6_q;

  kn_tp_dec_t dec_t3;
  kn_tp_entry_t [KN_WAYS-1:0] entry_t3;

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
    t4_cause_q <= t3_cause_q;
    t5_op_q <= t4_op_q;
    entry_t4_q <= entry_t3;
    entry_t5_q <= entry_t4_q;
    entry_t6_q <= entry_t5_q;
  end

  // T1: tag, RRIP and partition reads
  kn_tp_entry_t [KN_WAYS-1:0] ram_entry_t1;
  logic [KN_WAYS-1:0] ram_ce_t1;
  logic [KN_WAYS-1:0] ram_ue_t1;
  logic [KN_TP_RRIP_W-1:0] rrip_t1;
  kn_tp_part_t part_row_t1;
  logic [KN_WAYS-1:0] way_off;

  logic [KN_WAYS-1:0] tag_we;
  logic [KN_WAYS-1:0][SET_W-1:0] tag_wset;
  kn_tp_entry_t [KN_WAYS-1:0] tag_wentry;
  logic [KN_WAYS-1:0][CODE_W-1:0] tag_wflip;

  assign way_off = maint_tagpipe_pwr_down_i | way_busy_q;

  kn_tag_ram #(
      .NUM_SETS(NUM_SETS)
  ) u_tag_ram (
      .clk_i     (clk_i),
      .pwr_down_i(maint_tagpipe_pwr_down_i),
      .rd_en_i   (pick),
      .rd_set_i  (set_of(ingress_tagpipe_op_i)),
      .rd_entry_o(ram_entry_t1),
      .rd_ce_o   (ram_ce_t1),
      .rd_ue_o   (ram_ue_t1),
      .wr_en_i   (tag_we),
      .wr_set_i  (tag_wset),
      .wr_entry_i(tag_wentry),
      .wr_flip_i (tag_wflip)
  );

  logic rrip_we;
  logic [SET_W-1:0] rrip_wset;
  logic [KN_TP_RRIP_W-1:0] rrip_wdata;

  kn_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(KN_TP_RRIP_W)
  ) u_rrip_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (rrip_we),
      .waddr_i   (rrip_wset),
      .wdata_i   (rrip_wdata),
      .re_i      (pick),
      .raddr_i   (set_of(ingress_tagpipe_op_i)),
      .rdata_o   (rrip_t1)
  );

  // T1 to T2: checked ways with powered-down and initializing ways blanked,
  // and the set compares for forwarding in T2
  kn_tp_entry_t [KN_WAYS-1:0] entry_t2_q;
  logic [KN_WAYS-1:0] ce_t2_q;
  logic [KN_WAYS-1:0] ue_t2_q;
  logic [KN_TP_RRIP_W-1:0] rrip_t2_q;
  kn_tp_part_t part_row_t2_q;
  logic fwd4_t2_q, fwd5_t2_q, fwd6_t2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry_t2_q[way] <= way_off[way] ? '0 : ram_entry_t1[way];
      ce_t2_q[way] <= ram_ce_t1[way] && !way_off[way];
      ue_t2_q[way] <= ram_ue_t1[way] && !way_off[way];
    end
    rrip_t2_q <= rrip_t1;
    part_row_t2_q <= part_row_t1;
    fwd4_t2_q <= t3_valid_q && (set_of(t3_op_q) == set_of(t1_op_q));
    fwd5_t2_q <= t4_valid_q && (set_of(t4_op_q) == set_of(t1_op_q));
    fwd6_t2_q <= t5_valid_q && (set_of(t5_op_q) == set_of(t1_op_q));
  end

  // T2: forwarding of the tag and RRIP writes not yet visible in the RAMs
  kn_tp_entry_t [KN_WAYS-1:0] entry_t2;
  logic [KN_WAYS-1:0] ce_t2;
  logic [KN_WAYS-1:0] ue_t2;
  logic [KN_WAYS-1:0] hit_t2;
  logic [KN_TP_RRIP_W-1:0] rrip_t2;
  logic [KN_LINE_W-1:0] tag_t2;

  assign tag_t2 = t2_op_q.line >> SET_W;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry_t2[way] = entry_t2_q[way];
      ce_t2[way] = ce_t2_q[way];
      ue_t2[way] = ue_t2_q[way];
      if (fwd4_t2_q && dec_t4_q.tag_we[way]) begin
        entry_t2[way] = entry_t4_q[way];
      end else if (fwd5_t2_q && dec_t5_q.tag_we[way]) begin
        entry_t2[way] = entry_t5_q[way];
      end else if (fwd6_t2_q && dec_t6_q.tag_we[way]) begin
        entry_t2[way] = entry_t6_q[way];
      end
      if ((fwd4_t2_q && dec_t4_q.tag_we[way]) || (fwd5_t2_q && dec_t5_q.tag_we[way])
          || (fwd6_t2_q && dec_t6_q.tag_we[way])) begin
        ce_t2[way] = 1'b0;
        ue_t2[way] = 1'b0;
      end
      if (way_off[way]) begin
        entry_t2[way] = '0;
        ce_t2[way] = 1'b0;
        ue_t2[way] = 1'b0;
      end
      hit_t2[way] = entry_t2[way].valid && !ue_t2[way] && (entry_t2[way].tag == tag_t2);
    end
    if (fwd4_t2_q && dec_t4_q.rrip_we) begin
      rrip_t2 = dec_t4_q.rrip;
    end else if (fwd5_t2_q && dec_t5_q.rrip_we) begin
      rrip_t2 = dec_t5_q.rrip;
    end else if (fwd6_t2_q && dec_t6_q.rrip_we) begin
      rrip_t2 = dec_t6_q.rrip;
    end else begin
      rrip_t2 = rrip_t2_q;
    end
  end

  // T2 lookups of the neighbouring tables
  assign tagpipe_mshr_line_t2_o = t2_op_q.line;
  assign tagpipe_mem_line_t2_o  = t2_op_q.line;
  assign tagpipe_data_set_t2_o  = set_of(t2_op_q);

  logic queue_match_t2;
  logic [KN_EXCL_MONS-1:0] mon_match_t2;
  logic at_quota_t2;
  logic above_quota_t2;
  logic stash_over_t2;
  logic [1:0] pend_alloc_t2;
  logic [1:0] pend_stash_t2;
  logic [KN_WAYS-1:0] hit_t3_q;

  // Allocations of the partition in T3 (any miss that may allocate) and T4
  assign pend_alloc_t2 = 2'(t3_valid_q && kn_op_port(
      t3_op_q
  ) && (t3_op_q.part == t2_op_q.part) && (hit_t3_q == '0)) +
      2'(dec_t4_q.occ_inc && (dec_t4_q.occ_inc_part == t2_op_q.part));
  assign pend_stash_t2 = 2'(t3_valid_q && (t3_op_q.op == KN_OP_WRITE) && t3_op_q.io_port
          && t3_op_q.stash
          && (t3_op_q.part == t2_op_q.part))
      + 2'(dec_t4_q.stash_inc && (dec_t4_q.stash_inc_part == t2_op_q.part));

  // T2 to T3
  kn_tp_entry_t [KN_WAYS-1:0] entry_t3_q;
  logic [KN_WAYS-1:0] ce_t3_q;
  logic [KN_WAYS-1:0] ue_t3_q;
  logic [KN_TP_RRIP_W-1:0] rrip_t3_q;
  // The quotas are compared in T2, T3 reads only the mask (the checker reads
  // the quota)
  /* verilator lint_off UNUSEDSIGNAL */
  kn_tp_part_t part_row_t3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic at_quota_t3_q, above_quota_t3_q, stash_over_t3_q;
  logic queue_match_t3_q, behind_older_t3_q;
  logic older_ahead_t4_q, older_ahead_t5_q;
  logic same_line_t4_q, same_line_t5_q;
  logic same_set_t4_q, same_set_t5_q, same_set_t6_q;
  logic mshr_hit_t3_q;
  logic [KN_MSHR_W-1:0] mshr_idx_t3_q;
  logic mshr_no_alloc_t3_q, mshr_wr_reserved_t3_q, mshr_merging_t3_q;
  logic [KN_SEC_W:0] mshr_sec_count_t3_q;
  logic [KN_WAYS-1:0] mshr_pending_t3_q;
  kn_mshr_alloc_t [KN_WAYS-1:0] mshr_info_t3_q;
  logic [KN_MSHR_W:0] mshr_free_t3_q;
  logic mem_wb_hit_t3_q, mem_wb_fwd_t3_q, mem_trk_hit_t3_q;
  logic [KN_WB_W-1:0] mem_fwd_idx_t3_q;
  logic [KN_WB_W:0] mem_wb_free_t3_q;
  logic [KN_MTRK_W:0] mem_trk_free_t3_q;
  logic [KN_WAYS-1:0] locked_t3_q;
  logic [KN_EXCL_MONS-1:0] mon_match_t3_q;

  always_ff @(posedge clk_i) begin
    entry_t3_q <= entry_t2;
    ce_t3_q <= ce_t2;
    ue_t3_q <= ue_t2;
    hit_t3_q <= hit_t2;
    rrip_t3_q <= rrip_t2;
    part_row_t3_q <= part_row_t2_q;
    at_quota_t3_q <= at_quota_t2;
    above_quota_t3_q <= above_quota_t2;
    stash_over_t3_q <= stash_over_t2;
    queue_match_t3_q <= queue_match_t2;
    behind_older_t3_q <= (t1_valid_q && t1_op_q.replayed && same_line(
        t1_op_q, t2_op_q
    ) && kn_age_older(
        t1_op_q.age, t2_op_q.age
    )) || (pick && ingress_tagpipe_op_i.replayed && same_line(
        ingress_tagpipe_op_i, t2_op_q
    ) && kn_age_older(
        ingress_tagpipe_op_i.age, t2_op_q.age
    ));
    older_ahead_t4_q <= kn_age_older(t3_op_q.age, t2_op_q.age);
    older_ahead_t5_q <= kn_age_older(t4_op_q.age, t2_op_q.age);
    same_line_t4_q <= t3_valid_q && same_line(t3_op_q, t2_op_q);
    same_line_t5_q <= t4_valid_q && same_line(t4_op_q, t2_op_q);
    same_set_t4_q <= t3_valid_q && (set_of(t3_op_q) == set_of(t2_op_q));
    same_set_t5_q <= t4_valid_q && (set_of(t4_op_q) == set_of(t2_op_q));
    same_set_t6_q <= t5_valid_q && (set_of(t5_op_q) == set_of(t2_op_q));
    mshr_hit_t3_q <= mshr_tagpipe_hit_t2_i;
    mshr_idx_t3_q <= mshr_tagpipe_idx_t2_i;
    mshr_no_alloc_t3_q <= mshr_tagpipe_no_alloc_t2_i;
    mshr_wr_reserved_t3_q <= mshr_tagpipe_wr_reserved_t2_i;
    mshr_merging_t3_q <= mshr_tagpipe_merging_t2_i;
    mshr_sec_count_t3_q <= mshr_tagpipe_sec_full_t2_i
        ? (KN_SEC_W + 1)'(KN_SEC_MAX) : mshr_tagpipe_sec_count_t2_i;
    mshr_pending_t3_q <= mshr_tagpipe_pending_ways_t2_i;
    mshr_info_t3_q <= mshr_tagpipe_pending_info_t2_i;
    mshr_free_t3_q <= mshr_tagpipe_free_count_t2_i;
    mem_wb_hit_t3_q <= mem_tagpipe_wb_hit_t2_i;
    mem_wb_fwd_t3_q <= mem_tagpipe_wb_fwd_t2_i;
    mem_trk_hit_t3_q <= mem_tagpipe_trk_hit_t2_i;
    mem_fwd_idx_t3_q <= mem_tagpipe_wb_fwd_idx_t2_i;
    mem_wb_free_t3_q <= mem_tagpipe_wb_free_count_t2_i;
    mem_trk_free_t3_q <= mem_tagpipe_trk_free_count_t2_i;
    locked_t3_q <= data_tagpipe_locked_ways_t2_i;
    mon_match_t3_q <= mon_match_t2;
  end

  // T3: decision with victim choice, stash policy and exclusive check
  kn_tp_entry_t [KN_WAYS-1:0] repl_entry;
  logic [KN_TP_RRIP_W-1:0] repl_rrip;
  logic [KN_WAYS-1:0] repl_pending;
  logic repl_need_clean;
  logic [KN_RRPV_W-1:0] repl_insert;
  logic repl_alloc;
  logic repl_evict;
  logic [KN_WAY_W-1:0] repl_way;
  logic [KN_TP_RRIP_W-1:0] repl_rrip_new;
  logic stash_hit;
  logic stash_hit_bit;
  logic stash_is;
  logic stash_alloc_ok;
  logic stash_set_bit;
  logic stash_clear_bit;
  logic excl_ok_t3;
  logic [KN_EXCL_MONS-1:0] mon_onehot_t4;
  logic [KN_EXCL_MONS-1:0] mon_onehot_t5_q;
  logic [KN_MSHR_W-1:0] mshr_idx_t5;
  logic [KN_RSV_NUM-1:0] rsv_valid_q;
  logic [KN_RSV_NUM-1:0][KN_AGE_W-1:0] rsv_age_q;

  kn_tp_decide #(
      .NUM_SETS(NUM_SETS)
  ) u_decide (
      .valid_i             (t3_valid_q),
      .op_i                (t3_op_q),
      .last_cause_i        (t3_cause_q),
      .maint_cmd_i         (maint_tagpipe_cmd_i),
      .entry_i             (entry_t3_q),
      .ce_i                (ce_t3_q),
      .ue_i                (ue_t3_q),
      .hit_i               (hit_t3_q),
      .rrip_i              (rrip_t3_q),
      .queue_match_i       (queue_match_t3_q),
      .behind_older_i      (behind_older_t3_q),
      .older_ahead_t4_i    (older_ahead_t4_q),
      .older_ahead_t5_i    (older_ahead_t5_q),
      .same_line_t4_i      (same_line_t4_q),
      .same_line_t5_i      (same_line_t5_q),
      .same_set_t4_i       (same_set_t4_q),
      .same_set_t5_i       (same_set_t5_q),
      .same_set_t6_i       (same_set_t6_q),
      .dec_t4_i            (dec_t4_q),
      .entry_t4_i          (entry_t4_q),
      .mshr_alloc_idx_t4_i (mshr_tagpipe_alloc_idx_t4_i),
      .dec_t5_i            (dec_t5_q),
      .dec_t6_i            (dec_t6_q),
      .mshr_hit_i          (mshr_hit_t3_q),
      .mshr_idx_i          (mshr_idx_t3_q),
      .mshr_no_alloc_i     (mshr_no_alloc_t3_q),
      .mshr_wr_reserved_i  (mshr_wr_reserved_t3_q),
      .mshr_merging_i      (mshr_merging_t3_q),
      .mshr_sec_count_i    (mshr_sec_count_t3_q),
      .mshr_pending_ways_i (mshr_pending_t3_q),
      .mshr_pending_info_i (mshr_info_t3_q),
      .mshr_free_count_i   (mshr_free_t3_q),
      .mem_wb_hit_i        (mem_wb_hit_t3_q),
      .mem_wb_fwd_i        (mem_wb_fwd_t3_q),
      .mem_wb_fwd_idx_i    (mem_fwd_idx_t3_q),
      .mem_trk_hit_i       (mem_trk_hit_t3_q),
      .mem_wb_free_count_i (mem_wb_free_t3_q),
      .mem_trk_free_count_i(mem_trk_free_t3_q),
      .locked_i            (locked_t3_q),
      .excl_ok_i           (excl_ok_t3),
      .rsp_free_i          (data_tagpipe_rsp_free_i),
      .ack_free_i          (data_tagpipe_ack_free_i),
      .merge_wait_i        (data_tagpipe_merge_wait_i),
      .rsv_valid_i         (rsv_valid_q),
      .rsv_age_i           (rsv_age_q),
      .pwr_down_i          (maint_tagpipe_pwr_down_i),
      .way_busy_i          (way_busy_q),
      .repl_entry_o        (repl_entry),
      .repl_rrip_o         (repl_rrip),
      .repl_pending_o      (repl_pending),
      .repl_need_clean_o   (repl_need_clean),
      .repl_insert_o       (repl_insert),
      .repl_alloc_i        (repl_alloc),
      .repl_evict_i        (repl_evict),
      .repl_way_i          (repl_way),
      .repl_rrip_i         (repl_rrip_new),
      .stash_hit_o         (stash_hit),
      .stash_hit_bit_o     (stash_hit_bit),
      .stash_i             (stash_is),
      .stash_alloc_ok_i    (stash_alloc_ok),
      .stash_set_bit_i     (stash_set_bit),
      .stash_clear_bit_i   (stash_clear_bit),
      .dec_o               (dec_t3),
      .entry_o             (entry_t3)
  );

  kn_stash u_stash (
      .op_t3_i           (t3_op_q),
      .stash_over_t3_i   (stash_over_t3_q),
      .hit_t3_i          (stash_hit),
      .hit_stash_bit_t3_i(stash_hit_bit),
      .stash_t3_o        (stash_is),
      .alloc_ok_t3_o     (stash_alloc_ok),
      .set_bit_t3_o      (stash_set_bit),
      .clear_bit_t3_o    (stash_clear_bit)
  );

  kn_atomic u_atomic (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .line_t2_i      (t2_op_q.line),
      .port_t2_i      (t2_op_q.port),
      .id_t2_i        (t2_op_q.axi_id),
      .match_t2_o     (mon_match_t2),
      .match_t3_i     (mon_match_t3_q),
      .port_t3_i      (t3_op_q.port),
      .id_t3_i        (t3_op_q.axi_id),
      .same_line_t4_i (same_line_t4_q),
      .same_line_t5_i (same_line_t5_q),
      .set_t5_i       (dec_t5_q.mon_set),
      .clear_t5_i     (dec_t5_q.mon_clear),
      .port_t5_i      (t5_op_q.port),
      .id_t5_i        (t5_op_q.axi_id),
      .set_onehot_t5_i(mon_onehot_t5_q),
      .excl_ok_t3_o   (excl_ok_t3),
      .set_t4_i       (dec_t4_q.mon_set),
      .clear_t4_i     (dec_t4_q.mon_clear),
      .line_t4_i      (t4_op_q.line),
      .port_t4_i      (t4_op_q.port),
      .id_t4_i        (t4_op_q.axi_id),
      .set_onehot_t4_o(mon_onehot_t4)
  );

  // Partition table, counters and victim choice
  logic part_wr;
  logic [KN_PART_W-1:0] part_wr_idx;
  kn_tp_part_t part_wr_row;

  always_comb begin
    part_wr = csr_part_wr_i;
    part_wr_idx = csr_part_wr_idx_i;
    part_wr_row = '{
        way_mask: csr_part_wr_cfg_i.way_mask,
        quota: csr_part_wr_cfg_i.quota,
        stash_quota: csr_part_wr_cfg_i.stash_quota
    };
    if (init_q) begin
      part_wr = {1'b0, init_count_q} < (InitW + 1)'(KN_PARTS);
      part_wr_idx = KN_PART_W'(init_count_q);
      part_wr_row = PartDefault;
    end
  end

  kn_repl u_repl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .part_wr_i           (part_wr),
      .part_wr_idx_i       (part_wr_idx),
      .part_wr_row_i       (part_wr_row),
      .part_rd_i           (pick),
      .part_rd_idx_i       (ingress_tagpipe_op_i.part),
      .part_rd_row_t1_o    (part_row_t1),
      .part_t2_i           (t2_op_q.part),
      .quota_t2_i          (part_row_t2_q.quota),
      .stash_quota_t2_i    (part_row_t2_q.stash_quota),
      .pend_alloc_t2_i     (pend_alloc_t2),
      .pend_stash_t2_i     (pend_stash_t2),
      .at_quota_t2_o       (at_quota_t2),
      .above_quota_t2_o    (above_quota_t2),
      .stash_over_t2_o     (stash_over_t2),
      .entry_t3_i          (repl_entry),
      .rrip_t3_i           (repl_rrip),
      .part_t3_i           (t3_op_q.part),
      .way_mask_t3_i       (part_row_t3_q.way_mask),
      .alloc_ways_i        (maint_tagpipe_alloc_ways_i & ~way_off),
      .pwr_down_i          (way_off),
      .pending_t3_i        (repl_pending),
      .at_quota_t3_i       (at_quota_t3_q),
      .above_quota_t3_i    (above_quota_t3_q),
      .need_clean_t3_i     (repl_need_clean),
      .insert_rrpv_t3_i    (repl_insert),
      .alloc_t3_o          (repl_alloc),
      .evict_t3_o          (repl_evict),
      .way_t3_o            (repl_way),
      .rrip_t3_o           (repl_rrip_new),
      .occ_inc_t4_i        (dec_t4_q.occ_inc),
      .occ_inc_part_t4_i   (dec_t4_q.occ_inc_part),
      .occ_dec0_t4_i       (dec_t4_q.occ_dec0),
      .occ_dec0_part_t4_i  (dec_t4_q.occ_dec0_part),
      .occ_dec1_t4_i       (dec_t4_q.occ_dec1),
      .occ_dec1_part_t4_i  (dec_t4_q.occ_dec1_part),
      .stash_inc_t4_i      (dec_t4_q.stash_inc),
      .stash_inc_part_t4_i (dec_t4_q.stash_inc_part),
      .stash_dec0_t4_i     (dec_t4_q.stash_dec0),
      .stash_dec0_part_t4_i(dec_t4_q.stash_dec0_part),
      .stash_dec1_t4_i     (dec_t4_q.stash_dec1),
      .stash_dec1_part_t4_i(dec_t4_q.stash_dec1_part),
      .hit_t4_i            (dec_t4_q.count_hit),
      .miss_t4_i           (dec_t4_q.count_miss),
      .count_part_t4_i     (t4_op_q.part),
      .stat_req_i          (csr_stat_req_i),
      .stat_req_info_i     (csr_stat_req_info_i),
      .stat_valid_o        (tagpipe_csr_stat_valid_o),
      .stat_data_o         (tagpipe_csr_stat_data_o)
  );

  // Replay queue
  logic [QueueCntW-1:0] queue_free;
  logic [KN_RSV_NUM-1:0] queue_rsv_valid;
  logic [KN_RSV_NUM-1:0][KN_AGE_W-1:0] queue_rsv_age;
  kn_tp_replay_t replay_push;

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
      .rsv_age_o           (queue_rsv_age),
      .mshr_free_count_i   (mshr_tagpipe_free_count_t2_i),
      .mem_wb_free_count_i (mem_tagpipe_wb_free_count_t2_i),
      .mem_trk_free_count_i(mem_tagpipe_trk_free_count_t2_i),
      .mshr_retire_i       (mshr_tagpipe_retire_i),
      .mshr_retire_line_i  (mshr_tagpipe_retire_line_i),
      .mem_fill_i          (mem_tagpipe_fill_i),
      .mem_wb_freed_i      (mem_tagpipe_wb_freed_i),
      .mem_trk_freed_i     (mem_tagpipe_trk_freed_i),
      .mem_trk_freed_line_i(mem_tagpipe_trk_freed_line_i),
      .data_rmw_done_i     (data_tagpipe_rmw_done_i),
      .data_rmw_done_set_i (data_tagpipe_rmw_done_set_i),
      .data_rsp_freed_i    (data_tagpipe_rsp_freed_i)
  );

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

  // Oldest waiter per resource, in the queue or on its way back through the
  // pipe
  logic [KN_RSV_NUM-1:0] rsv_valid;
  logic [KN_RSV_NUM-1:0][KN_AGE_W-1:0] rsv_age;
  kn_replay_e [KN_RSV_NUM-1:0] rsv_cause;

  assign rsv_cause = {KN_RPL_MTRK_FULL, KN_RPL_WB_FULL, KN_RPL_MSHR_FULL};

  function automatic logic waiter_older(input logic valid, input kn_replay_e stage_cause,
                                        input kn_replay_e cause, input logic [KN_AGE_W-1:0] age,
                                        input logic found, input logic [KN_AGE_W-1:0] oldest);
    return valid && (stage_cause == cause) && (!found || kn_age_older(age, oldest));
  endfunction

  always_comb begin
    for (int unsigned resource = 0; resource < KN_RSV_NUM; resource++) begin
      rsv_valid[resource] = queue_rsv_valid[resource];
      rsv_age[resource]   = queue_rsv_age[resource];
      if (waiter_older(
              t1_valid_q,
              t1_cause_q,
              rsv_cause[resource],
              t1_op_q.age,
              rsv_valid[resource],
              rsv_age[resource]
          )) begin
        rsv_valid[resource] = 1'b1;
        rsv_age[resource]   = t1_op_q.age;
      end
      if (waiter_older(
              t2_valid_q,
              t2_cause_q,
              rsv_cause[resource],
              t2_op_q.age,
              rsv_valid[resource],
              rsv_age[resource]
          )) begin
        rsv_valid[resource] = 1'b1;
        rsv_age[resource]   = t2_op_q.age;
      end
      if (waiter_older(
              t3_valid_q,
              t3_cause_q,
              rsv_cause[resource],
              t3_op_q.age,
              rsv_valid[resource],
              rsv_age[resource]
          )) begin
        rsv_valid[resource] = 1'b1;
        rsv_age[resource]   = t3_op_q.age;
      end
      if (waiter_older(
              dec_t4_q.replay,
              t4_cause_q,
              rsv_cause[resource],
              t4_op_q.age,
              rsv_valid[resource],
              rsv_age[resource]
          )) begin
        rsv_valid[resource] = 1'b1;
        rsv_age[resource]   = t4_op_q.age;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= '0;
      rsv_age_q   <= '0;
    end else begin
      rsv_valid_q <= rsv_valid;
      rsv_age_q   <= rsv_age;
    end
  end

  // T3 to T4 to T5 to T6 records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_t4_q <= '0;
      dec_t5_q <= '0;
      dec_t6_q <= '0;
      mon_onehot_t5_q <= '0;
    end else begin
      dec_t4_q <= t3_valid_q ? dec_t3 : '0;
      dec_t5_q <= dec_t4_q;
      dec_t5_q.mshr_idx <= mshr_idx_t5;
      dec_t6_q <= dec_t5_q;
      mon_onehot_t5_q <= mon_onehot_t4;
    end
  end

  assign mshr_idx_t5 = dec_t4_q.mshr_alloc ? mshr_tagpipe_alloc_idx_t4_i : dec_t4_q.mshr_idx;

  // T4: tag and RRIP writes, with initialization and error injection
  logic inject_pending_q;
  // The tag select bit is used only at capture
  /* verilator lint_off UNUSEDSIGNAL */
  kn_inject_t inject_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KN_WAYS-1:0] pipe_we;
  logic [KN_WAYS-1:0] inject_way;
  logic [CODE_W-1:0] inject_flip;
  logic inject_now;

  assign pipe_we = dec_t4_q.tag_we & ~way_busy_q & ~maint_tagpipe_pwr_down_i;
  assign inject_way = pipe_we & ~(pipe_we - 1'b1);
  assign inject_now = inject_pending_q && (pipe_we != '0) && !init_q;

  always_comb begin
    inject_flip = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      inject_flip[index] = (10'(index) == inject_cfg_q.bit0)
          || (inject_cfg_q.double_bit && (10'(index) == inject_cfg_q.bit1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_pending_q <= 1'b0;
    end else if (csr_inject_i && csr_inject_cfg_i.tag) begin
      inject_pending_q <= 1'b1;
    end else if (inject_now) begin
      inject_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_inject_i && csr_inject_cfg_i.tag) begin
      inject_cfg_q <= csr_inject_cfg_i;
    end
  end

  assign tagpipe_csr_inject_done_o = inject_now;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      tag_we[way] = init_q || way_busy_q[way] || pipe_we[way];
      tag_wset[way] = init_q ?
          SET_W'(init_count_q) : (way_busy_q[way] ? walk_set_q : set_of(t4_op_q));
      tag_wentry[way] = (init_q || way_busy_q[way]) ? '0 : entry_t4_q[way];
      tag_wflip[way] = (inject_now && inject_way[way]) ? inject_flip : '0;
    end
    rrip_we = init_q || dec_t4_q.rrip_we;
    rrip_wset = init_q ? SET_W'(init_count_q) : set_of(t4_op_q);
    rrip_wdata = init_q ? '1 : dec_t4_q.rrip;
  end

  // T4: commits toward the MSHR, memory, data and ingress
  kn_mshr_alloc_t alloc_info_t4;

  always_comb begin
    alloc_info_t4 = dec_t4_q.alloc;
    alloc_info_t4.wr_wb_idx = mem_tagpipe_wb_idx_t4_i;
    alloc_info_t4.wr_trk_idx = mem_tagpipe_trk_idx_t4_i;
  end

  assign tagpipe_mshr_alloc_t4_o = dec_t4_q.mshr_alloc;
  assign tagpipe_mshr_alloc_info_t4_o = alloc_info_t4;
  assign tagpipe_mshr_append_t4_o = dec_t4_q.mshr_append;
  assign tagpipe_mshr_append_idx_t4_o = dec_t4_q.mshr_idx;

  always_comb begin
    tagpipe_mshr_sec_t4_o = '0;
    tagpipe_mshr_sec_t4_o.op = t4_op_q.op;
    tagpipe_mshr_sec_t4_o.port = t4_op_q.port;
    tagpipe_mshr_sec_t4_o.axi_id = t4_op_q.axi_id;
    tagpipe_mshr_sec_t4_o.tag = t4_op_q.tag;
    tagpipe_mshr_sec_t4_o.excl = dec_t4_q.sec_excl;
    tagpipe_mshr_sec_t4_o.has_wdb = t4_op_q.op inside {KN_OP_WRITE, KN_OP_ATOMIC};
    tagpipe_mshr_sec_t4_o.wdb_idx = t4_op_q.wdb_idx;
    tagpipe_mshr_sec_t4_o.amo = t4_op_q.amo;
  end

  assign tagpipe_mshr_inval_done_t4_o = dec_t4_q.inval_done;
  assign tagpipe_mshr_inval_idx_t4_o = t4_op_q.mshr;

  assign tagpipe_mem_wr_alloc_t4_o = dec_t4_q.mem_alloc;
  assign tagpipe_mem_wr_alloc_info_t4_o = '{
          line: dec_t4_q.mem_line,
          part: dec_t4_q.mem_part,
          wb_idx: mem_tagpipe_wb_idx_t4_i,
          trk_idx: mem_tagpipe_trk_idx_t4_i
      };
  assign tagpipe_mem_fwd_pin_t4_o = dec_t4_q.fwd_pin;
  assign tagpipe_mem_fwd_pin_idx_t4_o = dec_t4_q.fwd_idx;

  assign tagpipe_data_rsp_reserve_t4_o = dec_t4_q.rsp_reserve;
  assign tagpipe_data_ack_reserve_t4_o = dec_t4_q.ack_reserve;
  assign tagpipe_data_ack_t4_o = dec_t4_q.ack_now;
  assign tagpipe_data_ack_info_t4_o = '{
          port: t4_op_q.port,
          idx: t4_op_q.tag[KN_WTRK_W-1:0],
          resp: dec_t4_q.ack_resp,
          amo_data: '0
      };

  assign tagpipe_ingress_wdb_free_o = dec_t4_q.wdb_free;
  assign tagpipe_ingress_wdb_free_idx_o = t4_op_q.wdb_idx;
  assign tagpipe_ingress_miss_alloc_o = dec_t4_q.miss_token;
  assign tagpipe_ingress_miss_part_o = t4_op_q.part;

  assign tagpipe_maint_commit_o = dec_t4_q.maint_commit;
  assign tagpipe_maint_replay_o = dec_t4_q.maint_replay;

  // T5: issue to the data banks
  kn_data_op_t data_op_t5_q;
  logic data_valid_t5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_t5_q <= 1'b0;
    end else begin
      data_valid_t5_q <= dec_t4_q.data_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    data_op_t5_q <= '{
        dop: dec_t4_q.dop,
        set: KN_SET_W_MAX'(set_of(t4_op_q)),
        way: dec_t4_q.way,
        port: t4_op_q.port,
        tag: t4_op_q.tag,
        excl_ok: dec_t4_q.excl_ok,
        victim: dec_t4_q.victim,
        wb_idx: mem_tagpipe_wb_idx_t4_i,
        wdb_idx: t4_op_q.wdb_idx,
        amo: t4_op_q.amo,
        ack_late: dec_t4_q.ack_late,
        fix_tag: dec_t4_q.fix_tag
    };
  end

  assign tagpipe_data_valid_t5_o = data_valid_t5_q;
  assign tagpipe_data_op_t5_o = data_op_t5_q;

  // Tag error events, one per failing way, drained one per cycle
  localparam int unsigned ErrRecW = SET_W + KN_LINE_W + 2 * KN_WAYS;

  typedef struct packed {
    logic [SET_W-1:0]     set;
    logic [KN_LINE_W-1:0] line;
    logic [KN_WAYS-1:0]   ce;
    logic [KN_WAYS-1:0]   ue;
  } err_rec_t;

  err_rec_t err_push;
  err_rec_t err_head;
  // A tag event record is dropped when four are already waiting, since the
  // pipe cannot stall for the error log
  /* verilator lint_off UNUSEDSIGNAL */
  logic err_fifo_full;
  logic [2:0] err_unused_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic err_fifo_empty;
  logic err_fifo_pop;
  logic err_cur_valid_q;
  err_rec_t err_cur_q;
  logic [KN_WAYS-1:0] err_ways;
  logic [KN_WAYS-1:0] err_first;
  logic [KN_WAY_W-1:0] err_way;
  logic err_last;

  assign err_push = '{
          set: set_of(t4_op_q),
          line: kn_op_by_line(t4_op_q) ? t4_op_q.line : KN_LINE_W'(set_of(t4_op_q)),
          ce: dec_t4_q.err_ce,
          ue: dec_t4_q.err_ue
      };

  kn_fifo #(
      .WIDTH(ErrRecW),
      .DEPTH(4)
  ) u_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i ((dec_t4_q.err_ce | dec_t4_q.err_ue) != '0),
      .data_i (err_push),
      .full_o (err_fifo_full),
      .pop_i  (err_fifo_pop),
      .data_o (err_head),
      .empty_o(err_fifo_empty),
      .count_o(err_unused_count)
  );

  assign err_ways = (err_cur_q.ue != '0) ? err_cur_q.ue : err_cur_q.ce;
  assign err_first = err_ways & ~(err_ways - 1'b1);
  assign err_last = ((err_cur_q.ue | err_cur_q.ce) & ~err_first) == '0;
  assign err_fifo_pop = !err_fifo_empty && (!err_cur_valid_q || (err_tagpipe_ready_i && err_last));

  always_comb begin
    err_way = '0;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (err_first[way]) begin
        err_way = KN_WAY_W'(way);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_cur_valid_q <= 1'b0;
    end else if (err_fifo_pop) begin
      err_cur_valid_q <= 1'b1;
    end else if (err_tagpipe_ready_i && err_last) begin
      err_cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_fifo_pop) begin
      err_cur_q <= err_head;
    end else if (err_cur_valid_q && err_tagpipe_ready_i) begin
      err_cur_q.ue <= err_cur_q.ue & ~((err_cur_q.ue != '0) ? err_first : '0);
      err_cur_q.ce <= err_cur_q.ce & ~((err_cur_q.ue == '0) ? err_first : '0);
    end
  end

  assign tagpipe_err_valid_o = err_cur_valid_q;
  assign tagpipe_err_o = '{
          kind: (err_cur_q.ue != '0) ? KN_ERR_TAG_UE : KN_ERR_TAG_CE,
          set: KN_SET_W_MAX'(err_cur_q.set),
          way: err_way,
          line: err_cur_q.line,
          granule: '0,
          scrub: 1'b0,
          resp: (err_cur_q.ue != '0) ? KN_RESP_SLVERR : KN_RESP_OKAY
      };

endmodule
