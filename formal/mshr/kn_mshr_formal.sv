// Formal harness of kn_mshr and kn_mem at four MSHRs
//
// The harness plays the tag pipeline (lookup in T2, correction in T3 against
// the commits of T4 and T5, commit in T4), the fill merge of kn_data, ingress
// for the fill-error invalidation and the AXI memory, each free within its
// contract. KN_LINE, KN_ORDER and KN_RETIRE pick the property, KN_INVARIANTS
// adds the invariants that their induction needs, and KN_COVER the cover
// points that show the environment reaches the cases of interest.
module kn_mshr_formal
  import kn_pkg::*;
  import kn_mshr_pkg::*;
#(
    parameter int unsigned NUM = 4,
    parameter int unsigned WB_DEPTH = 2,
    parameter int unsigned TRK_DEPTH = 4,
    parameter int unsigned FILL_SLOTS = 4,
    parameter int unsigned POP_WAIT_MAX = 2,
    parameter int unsigned BANK_WAIT_MAX = 24,
    parameter int unsigned INVAL_ACCEPT_MAX = 2,
    // Cycles from the fill handshake: the walk (the tail is held while two
    // ops may still append), the closed lists ahead in bank order, then the
    // invalidation after a failed fill and the retirement pick. The
    // invalidation commits in T4, four cycles after ingress picks it.
    parameter int unsigned INVAL_COMMIT_MAX = 4,
    parameter int unsigned WALK_MAX = 2 + KN_SEC_MAX * (POP_WAIT_MAX + 1),
    parameter int unsigned CLOSED_MAX = FILL_SLOTS * (BANK_WAIT_MAX + 1),
    parameter int unsigned RETIRE_WAIT_MAX = NUM - 1,
    parameter int unsigned INVAL_PICK_MAX = (INVAL_ACCEPT_MAX + 1)
        + (NUM - 1) * (INVAL_ACCEPT_MAX + 2),
    parameter int unsigned POST_MAX = 2 + INVAL_PICK_MAX + INVAL_ACCEPT_MAX + INVAL_COMMIT_MAX + 1
        + RETIRE_WAIT_MAX,
    parameter int unsigned RETIRE_BOUND = WALK_MAX + CLOSED_MAX + POST_MAX
) (
    input logic clk_i,

    // Tag pipeline
    input logic       op_valid_i,
    input logic [1:0] op_line_i,
    input logic       op_evict_i,

    // Fill merge
    input logic pop_i,
    input logic bank_ready_i,
    input logic merge_err_i,
    input logic wb_send_i,
    input logic wb_pick_i,
    input logic wb_full_i,

    // Ingress
    input logic inval_ready_i,

    // Memory
    input logic       ar_ready_i,
    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       r_valid_i,
    input logic [1:0] r_id_i,
    input logic       r_err_i,
    input logic       b_valid_i,
    input logic [1:0] b_id_i
);

  localparam int unsigned LineW = 2;
  localparam int unsigned EntryW = $clog2(NUM);
  localparam int unsigned TrkW = $clog2(TRK_DEPTH);
  localparam int unsigned WbW = $clog2(WB_DEPTH);
  localparam int unsigned AgeW = $clog2(RETIRE_BOUND + 2);

  typedef logic [LineW-1:0] line_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [TrkW-1:0] trk_t;

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk_i) rst_n <= 1'b1;

  function automatic logic [KN_LINE_W-1:0] line_of(line_t line);
    return KN_LINE_W'(line);
  endfunction

  // Units under test
  logic t2_hit, t2_merging, t2_full, t2_trk_hit, t2_fwd;
  logic [KN_MSHR_W-1:0] t2_idx, alloc_idx, retire_idx, merge_idx;
  logic [KN_MSHR_W:0] t2_free;
  logic [KN_MSHR_W:0] t3_free;
  logic [KN_WB_W-1:0] t2_fwd_idx, wb_idx_t4;
  logic [KN_WB_W:0] t2_wb_free;
  logic [KN_MTRK_W-1:0] trk_idx_t4;
  logic [KN_MTRK_W:0] t2_trk_free;
  logic alloc, append, wr_alloc, pin, retire, fill_event, trk_freed;
  logic [KN_LINE_W-1:0] t2_line, trk_freed_line;
  kn_mshr_alloc_t alloc_info;
  kn_sec_t sec;
  logic [KN_MSHR_W-1:0] append_idx;
  logic merge_start, sec_valid, sec_last, sec_pop, merge_done;
  kn_mshr_info_t info;
  logic inval_valid, inval_ready, inval_done;
  kn_pipe_op_t inval_op;
  logic [KN_MSHR_W-1:0] inval_done_idx;
  logic req_valid, req_ready, req_blocked;
  kn_mshr_req_t req;
  logic [KN_MSHR_W-1:0] fill_idx, line_idx;
  logic [KN_LINE_W-1:0] mshr_line;
  logic fill_valid, fill_ready;
  kn_fill_t fill;
  kn_wb_data_t wb;
  logic wb_valid;
  kn_mem_wr_alloc_t wr_info;
  logic awvalid, wvalid, bready, arvalid, rready;
  logic [KN_MEM_ID_W-1:0] awid, arid;
  logic [KN_ADDR_W-1:0] awaddr, araddr;

  kn_mshr #(
      .NUM_SETS   (4),
      .NUM_ENTRIES(NUM)
  ) u_mshr (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .tagpipe_mshr_set_t1_i         ('0),
      .tagpipe_mshr_line_t2_i        (t2_line),
      .mshr_tagpipe_hit_t2_o         (t2_hit),
      .mshr_tagpipe_idx_t2_o         (t2_idx),
      .mshr_tagpipe_no_alloc_t2_o    (),
      .mshr_tagpipe_wr_reserved_t2_o (),
      .mshr_tagpipe_merging_t2_o     (t2_merging),
      .mshr_tagpipe_sec_full_t2_o    (t2_full),
      .mshr_tagpipe_sec_count_t2_o   (),
      .mshr_tagpipe_pending_ways_t2_o(),
      .tagpipe_mshr_repair_ways_t2_i ('0),
      .mshr_tagpipe_repair_t2_o      (),
      .mshr_tagpipe_repair_info_t2_o (),
      .mshr_tagpipe_free_count_t2_o  (t2_free),
      .mshr_tagpipe_free_count_t3_o  (t3_free),
      .tagpipe_mshr_alloc_t4_i       (alloc),
      .tagpipe_mshr_alloc_info_t4_i  (alloc_info),
      .tagpipe_mshr_append_t4_i      (append),
      .tagpipe_mshr_append_idx_t4_i  (append_idx),
      .tagpipe_mshr_sec_t4_i         (sec),
      .mshr_tagpipe_alloc_idx_t4_o   (alloc_idx),
      .tagpipe_mshr_repair_done_t4_i (1'b0),
      .tagpipe_mshr_inval_done_t4_i  (inval_done),
      .tagpipe_mshr_inval_idx_t4_i   (inval_done_idx),
      .mshr_tagpipe_retire_o         (retire),
      .mshr_tagpipe_retire_idx_o     (retire_idx),
      .mshr_tagpipe_retire_line_o    (),
      .data_mshr_merge_start_i       (merge_start),
      .data_mshr_merge_idx_i         (merge_idx),
      .mshr_data_info_o              (info),
      .mshr_data_sec_valid_o         (sec_valid),
      .mshr_data_sec_o               (),
      .mshr_data_sec_last_o          (sec_last),
      .data_mshr_sec_pop_i           (sec_pop),
      .data_mshr_merge_done_i        (merge_done),
      .data_mshr_merge_err_i         (merge_err_i),
      .mshr_ingress_inval_valid_o    (inval_valid),
      .mshr_ingress_inval_op_o       (inval_op),
      .ingress_mshr_inval_ready_i    (inval_ready),
      .mshr_mem_req_valid_o          (req_valid),
      .mshr_mem_req_o                (req),
      .mem_mshr_req_ready_i          (req_ready),
      .mem_mshr_req_blocked_i        (req_blocked),
      .mem_mshr_fill_i               (fill_event),
      .mem_mshr_fill_idx_i           (fill_idx),
      .mem_mshr_trk_freed_i          (trk_freed),
      .mem_mshr_trk_freed_line_i     (trk_freed_line),
      .mem_mshr_line_idx_i           (line_idx),
      .mshr_mem_line_o               (mshr_line)
  );

  kn_mem #(
      .NUM_SETS (4),
      .WB_DEPTH (WB_DEPTH),
      .TRK_DEPTH(TRK_DEPTH)
  ) u_mem (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_n),
      .tagpipe_mem_line_t2_i          (t2_line),
      .mem_tagpipe_wb_hit_t2_o        (),
      .mem_tagpipe_wb_fwd_t2_o        (t2_fwd),
      .mem_tagpipe_wb_fwd_idx_t2_o    (t2_fwd_idx),
      .mem_tagpipe_trk_hit_t2_o       (t2_trk_hit),
      .mem_tagpipe_wb_free_count_t2_o (t2_wb_free),
      .mem_tagpipe_trk_free_count_t2_o(t2_trk_free),
      .tagpipe_mem_wr_alloc_t4_i      (wr_alloc),
      .tagpipe_mem_wr_alloc_info_t4_i (wr_info),
      .mem_tagpipe_wb_idx_t4_o        (wb_idx_t4),
      .mem_tagpipe_trk_idx_t4_o       (trk_idx_t4),
      .tagpipe_mem_fwd_pin_t4_i       (pin),
      .tagpipe_mem_fwd_pin_idx_t4_i   (alloc_info.fwd_idx),
      .mem_tagpipe_fill_o             (fill_event),
      .mem_tagpipe_wb_freed_o         (),
      .mem_tagpipe_trk_freed_o        (trk_freed),
      .mem_tagpipe_trk_freed_line_o   (trk_freed_line),
      .data_mem_wb_valid_i            (wb_valid),
      .data_mem_wb_i                  (wb),
      .mem_data_fill_valid_o          (fill_valid),
      .mem_data_fill_o                (fill),
      .data_mem_fill_ready_i          (fill_ready),
      .m_axi_awvalid_o                (awvalid),
      .m_axi_awready_i                (aw_ready_i),
      .m_axi_awid_o                   (awid),
      .m_axi_awaddr_o                 (awaddr),
      .m_axi_awlen_o                  (),
      .m_axi_awsize_o                 (),
      .m_axi_awburst_o                (),
      .m_axi_awcache_o                (),
      .m_axi_awprot_o                 (),
      .m_axi_wvalid_o                 (wvalid),
      .m_axi_wready_i                 (w_ready_i),
      .m_axi_wdata_o                  (),
      .m_axi_wstrb_o                  (),
      .m_axi_wlast_o                  (),
      .m_axi_bvalid_i                 (b_valid_i),
      .m_axi_bready_o                 (bready),
      .m_axi_bid_i                    (KN_MEM_ID_W'(b_id_i)),
      .m_axi_bresp_i                  (2'b00),
      .m_axi_arvalid_o                (arvalid),
      .m_axi_arready_i                (ar_ready_i),
      .m_axi_arid_o                   (arid),
      .m_axi_araddr_o                 (araddr),
      .m_axi_arlen_o                  (),
      .m_axi_arsize_o                 (),
      .m_axi_arburst_o                (),
      .m_axi_arcache_o                (),
      .m_axi_arprot_o                 (),
      .m_axi_rvalid_i                 (r_valid_i),
      .m_axi_rready_o                 (rready),
      .m_axi_rid_i                    (KN_MEM_ID_W'(r_id_i)),
      .m_axi_rdata_i                  ('0),
      .m_axi_rresp_i                  (r_err_i ? 2'b10 : 2'b00),
      .m_axi_rlast_i                  (1'b1),
      .mem_maint_trk_busy_o           (),
      .csr_stat_req_i                 (1'b0),
      .csr_stat_req_info_i            ('0),
      .mem_csr_stat_valid_o           (),
      .mem_csr_stat_data_o            (),
      .mem_err_valid_o                (),
      .mem_err_o                      (),
      .err_mem_ready_i                (1'b1),
      .mshr_mem_req_valid_i           (req_valid),
      .mshr_mem_req_i                 (req),
      .mem_mshr_req_ready_o           (req_ready),
      .mem_mshr_req_blocked_o         (req_blocked),
      .mem_mshr_fill_idx_o            (fill_idx),
      .mem_mshr_line_idx_o            (line_idx),
      .mshr_mem_line_i                (mshr_line)
  );

  // Tag pipeline
  typedef struct packed {
    logic valid;
    logic evict;
    line_t line;
    logic hit;
    entry_t idx;
    logic merging;
    logic full;
    logic trk_hit;
    logic fwd;
    logic [WbW-1:0] fwd_idx;
    logic [2:0] wb_free;
    logic [2:0] trk_free;
  } stage_t;

  typedef struct packed {
    logic alloc;
    logic append;
    logic wr;
    line_t line;
    entry_t idx;
    logic fwd;
    logic [WbW-1:0] fwd_idx;
    logic wait_wb;
  } commit_t;

  stage_t t3_q;
  commit_t t4_q, t5_q;
  commit_t t3_decision;

  assign t2_line = line_of(op_line_i);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      t3_q <= '0;
    end else begin
      t3_q.valid <= op_valid_i;
      t3_q.evict <= op_evict_i;
      t3_q.line <= op_line_i;
      t3_q.hit <= t2_hit;
      t3_q.idx <= t2_idx[EntryW-1:0];
      t3_q.merging <= t2_merging;
      t3_q.full <= t2_full;
      t3_q.trk_hit <= t2_trk_hit;
      t3_q.fwd <= t2_fwd;
      t3_q.fwd_idx <= t2_fwd_idx[WbW-1:0];
      t3_q.wb_free <= t2_wb_free[2:0];
      t3_q.trk_free <= t2_trk_free[2:0];
    end
  end

  // T3 decision against the commits of T4 and T5
  always_comb begin
    logic hit;
    entry_t idx;
    logic merging;
    logic tracked;
    logic fwd;
    logic [2:0] wr_allocs;
    logic appended;
    hit = t3_q.hit;
    idx = t3_q.idx;
    merging = t3_q.merging;
    tracked = t3_q.trk_hit;
    fwd = t3_q.fwd;
    appended = 1'b0;
    wr_allocs = 3'(t4_q.wr) + 3'(t5_q.wr);
    if (t5_q.alloc && t5_q.line == t3_q.line) begin
      hit = 1'b1;
      idx = t5_q.idx;
      merging = 1'b0;
    end
    if (t4_q.alloc && t4_q.line == t3_q.line) begin
      hit = 1'b1;
      idx = alloc_idx[EntryW-1:0];
      merging = 1'b0;
    end
    if ((t4_q.append && t4_q.idx == idx) || (t5_q.append && t5_q.idx == idx)) begin
      appended = 1'b1;
    end
    if ((t4_q.wr && t4_q.line == t3_q.line) || (t5_q.wr && t5_q.line == t3_q.line)) begin
      tracked = 1'b1;
      fwd = 1'b0;
    end
    t3_decision = '0;
    t3_decision.line = t3_q.line;
    if (t3_q.valid && t3_q.evict) begin
      t3_decision.wr = !hit && t3_q.wb_free > wr_allocs && t3_q.trk_free > wr_allocs;
    end else if (t3_q.valid && hit) begin
      // A list that looked full, or took an append since T2, replays
      t3_decision.append = !merging && !t3_q.full && !appended;
      t3_decision.idx = idx;
    end else if (t3_q.valid) begin
      // The slice reads the MSHR free count live in T3, so only the T4
      // allocation is still missing from it
      t3_decision.alloc = 3'(t3_free) > 3'(t4_q.alloc);
      t3_decision.fwd = fwd;
      t3_decision.fwd_idx = t3_q.fwd_idx;
      t3_decision.wait_wb = tracked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      t4_q <= '0;
      t5_q <= '0;
    end else begin
      t4_q <= t3_decision;
      t5_q <= t4_q;
      t5_q.idx <= t4_q.alloc ? alloc_idx[EntryW-1:0] : t4_q.idx;
    end
  end

  always_comb begin
    alloc_info = '0;
    alloc_info.line = line_of(t4_q.line);
    alloc_info.fwd = t4_q.fwd;
    alloc_info.fwd_idx = KN_WB_W'(t4_q.fwd_idx);
    alloc_info.wait_wb = t4_q.wait_wb;
    sec = '0;
    sec.op = KN_OP_READ;
    wr_info = '0;
    wr_info.line = line_of(t4_q.line);
  end

  assign alloc = t4_q.alloc;
  assign append = t4_q.append;
  assign append_idx = KN_MSHR_W'(t4_q.idx);
  assign wr_alloc = t4_q.wr;
  assign pin = t4_q.alloc && t4_q.fwd;

  // Victim data for the write-back entries allocated
  logic [WB_DEPTH-1:0] wb_wants_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      wb_wants_q <= '0;
    end else begin
      if (wb_valid) wb_wants_q[wb.wb_idx[WbW-1:0]] <= 1'b0;
      if (wr_alloc) wb_wants_q[wb_idx_t4[WbW-1:0]] <= 1'b1;
    end
  end

  assign wb_valid  = wb_send_i && wb_wants_q[wb_pick_i];
  assign wb.wb_idx = KN_WB_W'(wb_pick_i);
  assign wb.data   = '0;
  assign wb.strb   = wb_full_i ? '1 : 64'h1;

  // Fill merge: the fill is taken when its walk starts, at most four lists
  // between walk start and bank write, each element popped within POP_WAIT_MAX
  // cycles and the oldest closed list written within BANK_WAIT_MAX cycles
  logic walking_q;
  logic [2:0] closed_q;
  logic [7:0] bank_wait_q;
  logic [7:0] pop_wait_q;
  logic closing;

  assign closing = sec_pop && sec_last;
  assign fill_ready = (!walking_q || closing) && (32'(closed_q) + 32'(walking_q) < FILL_SLOTS);
  assign merge_start = fill_valid && fill_ready;
  assign merge_idx = fill.mshr;
  assign sec_pop = sec_valid && (pop_i || pop_wait_q >= 8'(POP_WAIT_MAX));
  assign merge_done = closed_q != '0 && (bank_ready_i || bank_wait_q >= 8'(BANK_WAIT_MAX));

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      closed_q <= '0;
      bank_wait_q <= '0;
      pop_wait_q <= '0;
    end else begin
      if (merge_start) begin
        walking_q <= 1'b1;
      end else if (closing) begin
        walking_q <= 1'b0;
      end
      closed_q <= closed_q + 3'(closing) - 3'(merge_done);
      bank_wait_q <= (closed_q != '0 && !merge_done) ? bank_wait_q + 8'd1 : 8'd0;
      pop_wait_q <= (sec_valid && !sec_pop) ? pop_wait_q + 8'd1 : 8'd0;
    end
  end

  // Ingress takes the invalidation within INVAL_ACCEPT_MAX cycles, and it
  // commits in T4 INVAL_COMMIT_MAX cycles later. A later invalidation can be
  // taken while an earlier one is still on its way to T4.
  localparam int unsigned CommitLast = INVAL_COMMIT_MAX - 1;

  logic [7:0] inval_age_q;
  logic [INVAL_COMMIT_MAX-1:0] inval_commit_q;
  logic [INVAL_COMMIT_MAX-1:0][KN_MSHR_W-1:0] inval_commit_idx_q;

  assign inval_ready = inval_ready_i || inval_age_q >= 8'(INVAL_ACCEPT_MAX);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      inval_age_q <= '0;
      inval_commit_q <= '0;
      inval_commit_idx_q <= '0;
    end else begin
      inval_age_q <= (inval_valid && !inval_ready) ? inval_age_q + 8'd1 : 8'd0;
      inval_commit_q[0] <= inval_valid && inval_ready;
      inval_commit_idx_q[0] <= inval_op.mshr;
      for (int k = 1; k < INVAL_COMMIT_MAX; k++) begin
        inval_commit_q[k] <= inval_commit_q[k-1];
        inval_commit_idx_q[k] <= inval_commit_idx_q[k-1];
      end
    end
  end

  assign inval_done = inval_commit_q[CommitLast];
  assign inval_done_idx = inval_commit_idx_q[CommitLast];

  // Memory: outstanding reads, tracked writes and their handshakes
  logic [NUM-1:0] rd_out_q;
  line_t rd_line_q[NUM];
  logic [TRK_DEPTH-1:0] trk_q, aw_done_q, w_done_q;
  line_t trk_line_q[TRK_DEPTH];
  logic [TRK_DEPTH-1:0] older_q[TRK_DEPTH];
  logic ar_fire, aw_fire, w_fire, r_fire, b_fire;
  trk_t w_trk;

  assign ar_fire = arvalid && ar_ready_i;
  assign aw_fire = awvalid && aw_ready_i;
  assign w_fire  = wvalid && w_ready_i;
  assign r_fire  = r_valid_i && rready;
  assign b_fire  = b_valid_i && bready;
  assign w_trk   = u_mem.u_trk.w_trk_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      trk_q <= '0;
      aw_done_q <= '0;
      w_done_q <= '0;
      for (int t = 0; t < TRK_DEPTH; t++) older_q[t] <= '0;
    end else begin
      if (r_fire) rd_out_q[r_id_i[EntryW-1:0]] <= 1'b0;
      if (ar_fire) begin
        rd_out_q[arid[EntryW-1:0]]  <= 1'b1;
        rd_line_q[arid[EntryW-1:0]] <= araddr[KN_OFFS_W+:LineW];
      end
      if (b_fire) begin
        trk_q[b_id_i[TrkW-1:0]] <= 1'b0;
        aw_done_q[b_id_i[TrkW-1:0]] <= 1'b0;
        w_done_q[b_id_i[TrkW-1:0]] <= 1'b0;
        for (int t = 0; t < TRK_DEPTH; t++) older_q[t][b_id_i[TrkW-1:0]] <= 1'b0;
      end
      if (aw_fire) aw_done_q[awid[TrkW-1:0]] <= 1'b1;
      if (w_fire) w_done_q[w_trk] <= 1'b1;
      if (wr_alloc) begin
        trk_q[trk_idx_t4[TrkW-1:0]] <= 1'b1;
        trk_line_q[trk_idx_t4[TrkW-1:0]] <= t4_q.line;
        for (int t = 0; t < TRK_DEPTH; t++) begin
          older_q[trk_idx_t4[TrkW-1:0]][t] <= trk_q[t] && trk_line_q[t] == t4_q.line &&
              !(b_fire && b_id_i[TrkW-1:0] == trk_t'(t));
        end
      end
    end
  end

  // The memory answers only what it was asked: R for a read outstanding, B
  // for a write whose address and data it took (W carries the tracking index
  // of its write in the W queue, which stands for the AW order)
  always_comb begin
    if (rst_n) begin
      assume (!r_valid_i || (32'(r_id_i) < NUM && rd_out_q[r_id_i[EntryW-1:0]]));
      assume (!b_valid_i || (32'(b_id_i) < TRK_DEPTH && aw_done_q[b_id_i[TrkW-1:0]] &&
          w_done_q[b_id_i[TrkW-1:0]]));
    end
  end

  // MSHR table as the commit and retire ports show it
  logic [NUM-1:0] ghost_valid_q;
  line_t ghost_line_q[NUM];
  logic [NUM-1:0] filled_q;
  logic [AgeW-1:0] age_q[NUM];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ghost_valid_q <= '0;
      filled_q <= '0;
      for (int i = 0; i < NUM; i++) age_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM; i++) begin
        if (filled_q[i] && age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
      end
      if (retire) begin
        ghost_valid_q[retire_idx[EntryW-1:0]] <= 1'b0;
        filled_q[retire_idx[EntryW-1:0]] <= 1'b0;
        age_q[retire_idx[EntryW-1:0]] <= '0;
      end
      if (fill_event) begin
        filled_q[fill_idx[EntryW-1:0]] <= 1'b1;
        age_q[fill_idx[EntryW-1:0]] <= '0;
      end
      if (alloc) begin
        ghost_valid_q[alloc_idx[EntryW-1:0]] <= 1'b1;
        ghost_line_q[alloc_idx[EntryW-1:0]]  <= t4_q.line;
      end
    end
  end

`ifdef KN_LINE
  // One MSHR per line, entries whose retirement is not yet seen included
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < NUM; i++) begin
        for (int j = i + 1; j < NUM; j++) begin
          assert (!(ghost_valid_q[i] && ghost_valid_q[j] && ghost_line_q[i] == ghost_line_q[j]));
        end
      end
    end
  end
`endif

`ifdef KN_ORDER
  // No read passes a tracked write to its line, no write passes an older
  // write or an outstanding read of its line
  always_comb begin
    if (rst_n) begin
      if (ar_fire) begin
        for (int t = 0; t < TRK_DEPTH; t++) begin
          assert (!(trk_q[t] && trk_line_q[t] == araddr[KN_OFFS_W+:LineW]));
        end
      end
      if (aw_fire) begin
        assert (older_q[awid[TrkW-1:0]] == '0);
        for (int m = 0; m < NUM; m++) begin
          assert (!(rd_out_q[m] && rd_line_q[m] == awaddr[KN_OFFS_W+:LineW]));
        end
      end
    end
  end
`endif

`ifdef KN_RETIRE
  // Retirement within RETIRE_BOUND cycles of the fill handshake
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < NUM; i++) begin
        assert (32'(age_q[i]) <= RETIRE_BOUND);
      end
    end
  end
`endif

`ifdef KN_COVER
  // The environment reaches the cases the proofs are about
  always_comb begin
    if (rst_n) begin
      cover (req_blocked);
      cover (u_mem.fwd_take);
      cover (b_fire && u_mem.u_trk.trk_waits_q != '0);
      cover (inval_done);
      cover (closing && u_mshr.u_list.count_q[u_mshr.u_list.merge_idx_q] >= 4'd2);
      cover (closed_q == 3'd2);
      cover (retire && retire_idx == KN_MSHR_W'(NUM - 1));
    end
  end
`endif

`ifdef KN_INVARIANTS
  // Entry states of kn_mshr
  localparam logic [3:0] StFree = 4'd0;
  localparam logic [3:0] StIssue = 4'd1;
  localparam logic [3:0] StReq = 4'd2;
  localparam logic [3:0] StPark = 4'd3;
  localparam logic [3:0] StMem = 4'd4;
  localparam logic [3:0] StFilled = 4'd5;
  localparam logic [3:0] StMerge = 4'd6;
  localparam logic [3:0] StInval = 4'd7;
  localparam logic [3:0] StInvalWait = 4'd8;
  localparam logic [3:0] StRetire = 4'd9;

  // Queue entries of kn_mem as stored
  typedef struct packed {
    logic [KN_MSHR_W-1:0] idx;
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
  } ar_entry_t;

  typedef struct packed {
    trk_t                 trk;
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
  } aw_entry_t;

  logic [3:0] st[NUM];
  kn_mshr_alloc_t rec[NUM];
  logic [NUM-1:0] mv;
  logic [TRK_DEPTH-1:0] tv;
  logic [KN_LINE_W-1:0] tl[TRK_DEPTH];
  trk_t tp[TRK_DEPTH];
  ar_entry_t ar_slot[2];
  aw_entry_t aw_slot[2];
  logic [1:0] ar_count, aw_count;
  logic ar_rd, aw_rd;
  logic [NUM-1:0] in_ar;
  logic [TRK_DEPTH-1:0] in_aw;
  logic [2:0] done_count;
  logic [1:0] done_rd;
  entry_t done_slot[4];
  logic [NUM-1:0] in_done;
  logic [NUM-1:0] in_inval;
  logic [NUM-1:0] open_list;
  entry_t lowest_free;

  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      st[i]  = 4'(u_mshr.u_issue.state_q[i]);
      rec[i] = u_mshr.u_cam.record_q[i];
    end
    mv = u_mshr.u_cam.valid_q;
    lowest_free = '0;
    for (int i = NUM - 1; i >= 0; i--) begin
      if (!mv[i]) lowest_free = entry_t'(i);
    end
    tv = u_mem.u_trk.trk_valid_q;
    for (int t = 0; t < TRK_DEPTH; t++) begin
      tl[t] = u_mem.u_trk.trk_line_q[t];
      tp[t] = u_mem.u_trk.trk_pred_q[t];
    end
    ar_count = u_mem.u_ar_fifo.count_q;
    aw_count = u_mem.u_trk.aw_count_q;
    ar_rd = u_mem.u_ar_fifo.read_index_q;
    aw_rd = u_mem.u_trk.aw_read_q;
    for (int k = 0; k < 2; k++) begin
      ar_slot[k] = u_mem.u_ar_fifo.storage_q[ar_rd^1'(k)];
      // A slot written in the last cycle shows the RAM copy, as AW does
      aw_slot[k].trk = u_mem.u_trk.aw_trk_q[aw_rd^1'(k)];
      {aw_slot[k].line, aw_slot[k].part} =
          (u_mem.u_trk.aw_late_q && u_mem.u_trk.aw_late_slot_q == (aw_rd ^ 1'(k))) ?
          u_mem.u_trk.aw_ram_rdata : u_mem.u_trk.aw_addr_q[aw_rd^1'(k)];
    end
    done_count = u_mshr.u_list.u_done_fifo.count_q;
    done_rd = u_mshr.u_list.u_done_fifo.read_index_q;
    in_done = '0;
    for (int k = 0; k < 4; k++) begin
      done_slot[k] = u_mshr.u_list.u_done_fifo.storage_q[done_rd+2'(k)][EntryW-1:0];
      if (3'(k) < done_count) in_done[done_slot[k]] = 1'b1;
    end
    for (int i = 0; i < NUM; i++) begin
      open_list[i] = mv[i] && (st[i] == StIssue || st[i] == StReq || st[i] == StPark ||
          st[i] == StMem || (st[i] == StMerge && walking_q && u_mshr.u_list.merge_idx_q == entry_t'(i)));
    end
    in_inval = '0;
    if (u_mshr.u_issue.inval_valid_q) in_inval[u_mshr.u_issue.inval_idx_q] = 1'b1;
    for (int k = 0; k < INVAL_COMMIT_MAX; k++) begin
      if (inval_commit_q[k]) in_inval[inval_commit_idx_q[k][EntryW-1:0]] = 1'b1;
    end
    in_ar = '0;
    in_aw = '0;
    for (int k = 0; k < 2; k++) begin
      if (2'(k) < ar_count) in_ar[ar_slot[k].idx[EntryW-1:0]] = 1'b1;
      if (2'(k) < aw_count) in_aw[aw_slot[k].trk] = 1'b1;
    end
  end

`ifdef KN_RETIRE
  // Cycles since the merge done of each entry
  localparam int unsigned PostW = $clog2(POST_MAX + 2);
  logic [PostW-1:0] post_q[NUM];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM; i++) post_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM; i++) begin
        if (merge_done && u_mshr.u_list.done_idx_o == entry_t'(i)) begin
          post_q[i] <= PostW'(1);
        end else if (retire && retire_idx[EntryW-1:0] == entry_t'(i)) begin
          post_q[i] <= '0;
        end else if (post_q[i] != '0 && post_q[i] != '1) begin
          post_q[i] <= post_q[i] + 1'b1;
        end
      end
    end
  end

  // Cycles left until retirement
  int unsigned left[NUM];
  logic [NUM-1:0] walk_of;

  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      int unsigned hold;
      walk_of[i] = walking_q && u_mshr.u_list.merge_idx_q == entry_t'(i);
      hold = (u_mshr.u_list.hit_t3_q.valid && u_mshr.u_list.hit_t3_q.idx == entry_t'(i)) ? 2 :
          (u_mshr.u_list.hit_t4_q.valid && u_mshr.u_list.hit_t4_q.idx == entry_t'(i)) ? 1 : 0;
      left[i] = POST_MAX - 32'(post_q[i]);
      if (walk_of[i]) begin
        left[i] = hold + (KN_SEC_MAX - 32'(u_mshr.u_list.merge_pos_q)) * (POP_WAIT_MAX + 1)
            - 32'(pop_wait_q) + CLOSED_MAX + POST_MAX;
      end
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < done_count && done_slot[k] == entry_t'(i)) begin
          left[i] = (k + 1) * (BANK_WAIT_MAX + 1) - 32'(bank_wait_q) + POST_MAX;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (32'(pop_wait_q) <= POP_WAIT_MAX);
      if (pop_wait_q != '0) assert (sec_valid);
      assert (32'(bank_wait_q) <= BANK_WAIT_MAX);
      if (closed_q == '0) assert (bank_wait_q == '0);
      assert (32'(inval_age_q) <= INVAL_ACCEPT_MAX);
      if (!u_mshr.u_issue.inval_valid_q) assert (inval_age_q == '0);
      if (u_mshr.u_list.alloc_d1_q.valid) begin
        assert (st[u_mshr.u_list.alloc_d1_q.idx] == StIssue || st[u_mshr.u_list.alloc_d1_q.idx] == StReq);
      end
      if (u_mshr.u_list.alloc_d2_q.valid) begin
        assert (st[u_mshr.u_list.alloc_d2_q.idx] >= StIssue && st[u_mshr.u_list.alloc_d2_q.idx] <= StMem);
      end
      if (u_mshr.u_list.hit_t3_q.valid && walk_of[u_mshr.u_list.hit_t3_q.idx]) begin
        assert (u_mshr.u_list.merge_pos_q == '0);
      end
      if (u_mshr.u_cam.retire_q) begin
        assert (!mv[u_mshr.u_cam.retire_idx_q] && filled_q[u_mshr.u_cam.retire_idx_q]);
      end
      for (int i = 0; i < NUM; i++) begin
        assert (filled_q[i] == ((mv[i] && st[i] >= StMerge) ||
            (u_mshr.u_cam.retire_q && u_mshr.u_cam.retire_idx_q == entry_t'(i))));
        if (!filled_q[i]) assert (age_q[i] == '0 && post_q[i] == '0);
        if (walk_of[i] || in_done[i]) assert (post_q[i] == '0);
        if (filled_q[i] && !walk_of[i] && !in_done[i]) begin
          assert (post_q[i] != '0 && 32'(post_q[i]) <= POST_MAX);
        end
        if (st[i] == StInval) begin
          assert (32'(post_q[i]) + 1 + INVAL_ACCEPT_MAX + INVAL_COMMIT_MAX + 1 + RETIRE_WAIT_MAX
              <= POST_MAX);
        end
        if (u_mshr.u_issue.inval_valid_q && u_mshr.u_issue.inval_idx_q == entry_t'(i)) begin
          assert (32'(post_q[i]) + (INVAL_ACCEPT_MAX - 32'(inval_age_q)) + INVAL_COMMIT_MAX + 1
              + RETIRE_WAIT_MAX <= POST_MAX);
        end
        for (int k = 0; k < INVAL_COMMIT_MAX; k++) begin
          if (inval_commit_q[k] && inval_commit_idx_q[k][EntryW-1:0] == entry_t'(i)) begin
            assert (32'(post_q[i]) + (CommitLast - k) + RETIRE_WAIT_MAX + 1 <= POST_MAX);
          end
        end
        if (st[i] == StRetire) assert (32'(post_q[i]) + 1 <= POST_MAX);
        if (filled_q[i]) assert (32'(age_q[i]) + left[i] <= RETIRE_BOUND);
      end
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      // Entry table. The harness names no uncorrectable way, so no entry is
      // ever held for a tag repair.
      assert (u_mshr.u_cam.hold_q == '0 && u_mshr.u_cam.named_t3_q == '0);
      assert (32'(u_mshr.u_cam.free_count_q) + 32'($countones(mv)) == NUM);
      assert (u_mshr.u_cam.alloc_idx_q == lowest_free);
      for (int i = 0; i < NUM; i++) begin
        assert (st[i] <= StRetire && st[i] != StFilled);
        // A retired entry leaves the retire state when the retire port
        // names it, a cycle after the pick
        if (u_mshr.u_cam.retire_q && u_mshr.u_cam.retire_idx_q == entry_t'(i)) begin
          assert (!mv[i] && st[i] == StRetire);
        end else begin
          assert (mv[i] == (st[i] != StFree));
        end
        for (int j = i + 1; j < NUM; j++) begin
          if (mv[i] && mv[j]) assert (rec[i].line != rec[j].line);
        end
        if (mv[i]) begin
          assert (rec[i].line[KN_LINE_W-1:LineW] == '0);
          assert (!rec[i].no_alloc && !rec[i].wr_reserved);
        end
      end

      // Fill merge: the walk, the closed lists, the invalidation
      assert (walking_q == u_mshr.u_list.merge_active_q);
      assert (done_count == closed_q && done_count <= 3'd4);
      assert (32'(closed_q) + 32'(walking_q) <= FILL_SLOTS);
      assert (u_mshr.u_list.u_done_fifo.write_index_q == done_rd + done_count[1:0]);
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < done_count) begin
          assert (st[done_slot[k]] == StMerge);
          assert (!(walking_q && u_mshr.u_list.merge_idx_q == done_slot[k]));
          for (int j = k + 1; j < 4; j++) begin
            if (3'(j) < done_count) assert (done_slot[j] != done_slot[k]);
          end
        end
      end
      if (walking_q) begin
        assert (st[u_mshr.u_list.merge_idx_q] == StMerge);
        assert (u_mshr.u_list.merge_fetched_q);
        assert (u_mshr.u_list.merge_pos_q < u_mshr.u_list.count_q[u_mshr.u_list.merge_idx_q]);
      end
      if (u_mshr.u_issue.inval_valid_q) assert (st[u_mshr.u_issue.inval_idx_q] == StInvalWait);
      for (int k = 0; k < INVAL_COMMIT_MAX; k++) begin
        if (inval_commit_q[k]) begin
          assert (32'(inval_commit_idx_q[k]) < NUM);
          assert (st[inval_commit_idx_q[k][EntryW-1:0]] == StInvalWait);
          assert (!(u_mshr.u_issue.inval_valid_q &&
              u_mshr.u_issue.inval_idx_q == inval_commit_idx_q[k][EntryW-1:0]));
          for (int j = k + 1; j < INVAL_COMMIT_MAX; j++) begin
            if (inval_commit_q[j]) assert (inval_commit_idx_q[j] != inval_commit_idx_q[k]);
          end
        end
      end
      for (int i = 0; i < NUM; i++) begin
        if (st[i] == StMerge) begin
          assert (in_done[i] || (walking_q && u_mshr.u_list.merge_idx_q == entry_t'(i)));
        end
        assert (in_inval[i] == (st[i] == StInvalWait));
        if (mv[i]) assert (u_mshr.u_list.count_q[i] >= 4'd1 && u_mshr.u_list.count_q[i] <= 4'(KN_SEC_MAX));
      end

      // Ops that may still append hold their list open
      assert (u_mshr.u_list.hit_t3_q.valid == (t3_q.hit && !t3_q.merging && !t3_q.full));
      assert (u_mshr.u_list.hit_t3_q.idx == t3_q.idx);
      assert (u_mshr.u_list.alloc_d1_q.valid == t5_q.alloc);
      if (t5_q.alloc) assert (u_mshr.u_list.alloc_d1_q.idx == t5_q.idx);
      if (u_mshr.u_list.hit_t3_q.valid) assert (open_list[u_mshr.u_list.hit_t3_q.idx]);
      if (u_mshr.u_list.hit_t4_q.valid) assert (open_list[u_mshr.u_list.hit_t4_q.idx]);
      if (u_mshr.u_list.alloc_d1_q.valid) assert (open_list[u_mshr.u_list.alloc_d1_q.idx]);
      if (u_mshr.u_list.alloc_d2_q.valid) assert (open_list[u_mshr.u_list.alloc_d2_q.idx]);
      if (t4_q.append) begin
        assert (open_list[t4_q.idx]);
        assert (u_mshr.u_list.count_q[t4_q.idx] < 4'(KN_SEC_MAX));
        assert ((u_mshr.u_list.hit_t4_q.valid && u_mshr.u_list.hit_t4_q.idx == t4_q.idx) ||
            (u_mshr.u_list.alloc_d1_q.valid && u_mshr.u_list.alloc_d1_q.idx == t4_q.idx) ||
            (u_mshr.u_list.alloc_d2_q.valid && u_mshr.u_list.alloc_d2_q.idx == t4_q.idx));
      end
      if (t3_q.hit && !t3_q.merging && !t3_q.full &&
          u_mshr.u_list.count_q[t3_q.idx] == 4'(KN_SEC_MAX)) begin
        assert (t5_q.append && t5_q.idx == t3_q.idx);
      end

      // The T3 free count leads the table by at most the retirement of
      // this cycle
      assert (t3_free == t2_free || t3_free == t2_free + 1'b1);

      // Tag pipeline against the table
      if (t3_q.valid) begin
        assert (t3_q.trk_free <= 3'($countones(~tv)) + 3'(t5_q.wr));
        for (int i = 0; i < NUM; i++) begin
          if (mv[i] && rec[i].line[LineW-1:0] == t3_q.line) begin
            assert (t3_q.hit || (t5_q.alloc && t5_q.line == t3_q.line));
          end
        end
      end
      assert (!(t4_q.alloc && t4_q.wr));
      if (t4_q.alloc) assert (!(&mv));
      if (t4_q.wr) assert (!(&tv));
      for (int i = 0; i < NUM; i++) begin
        if ((t4_q.alloc || t4_q.wr) && mv[i]) begin
          assert (rec[i].line[LineW-1:0] != t4_q.line);
        end
      end

      // Request register
      if (u_mshr.u_issue.req_valid_q) begin
        assert (32'(u_mshr.u_issue.mshr_mem_req_o.idx) < NUM);
        assert (st[u_mshr.u_issue.req_idx] == StReq);
        assert (u_mshr.u_issue.mshr_mem_req_o.line == rec[u_mshr.u_issue.req_idx].line);
        assert (u_mshr.u_issue.mshr_mem_req_o.fwd == rec[u_mshr.u_issue.req_idx].fwd);
        assert (u_mshr.u_issue.mshr_mem_req_o.fwd_idx == rec[u_mshr.u_issue.req_idx].fwd_idx);
        assert (!u_mshr.u_issue.mshr_mem_req_o.own_trk);
      end
      for (int i = 0; i < NUM; i++) begin
        if (st[i] == StReq) assert (u_mshr.u_issue.req_valid_q && u_mshr.u_issue.req_idx == entry_t'(i));
      end

      // The request copy of the record holds what the request reads
      for (int i = 0; i < NUM; i++) begin
        if (mv[i]) begin
          kn_mshr_alloc_t copy;
          copy = u_mshr.u_issue.g_record_copy[0].u_record_ram.array_q[i];
          assert (copy.line == rec[i].line && copy.part == rec[i].part);
          assert (copy.fwd == rec[i].fwd && copy.fwd_idx == rec[i].fwd_idx);
          assert (copy.wr_reserved == rec[i].wr_reserved && copy.wr_trk_idx == rec[i].wr_trk_idx);
        end
      end

      // Reads: queued for AR, then outstanding, one place per entry
      assert (ar_count <= 2'd2);
      assert (u_mem.u_ar_fifo.write_index_q == (ar_rd ^ ar_count[0]));
      if (ar_count == 2'd2) assert (ar_slot[0].idx != ar_slot[1].idx);
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < ar_count) begin
          assert (32'(ar_slot[k].idx) < NUM);
          assert (st[ar_slot[k].idx[EntryW-1:0]] == StMem);
          assert (!rec[ar_slot[k].idx[EntryW-1:0]].fwd);
          assert (ar_slot[k].line == rec[ar_slot[k].idx[EntryW-1:0]].line);
        end
      end
      for (int m = 0; m < NUM; m++) begin
        if (rd_out_q[m]) begin
          assert (st[m] == StMem && !rec[m].fwd && !in_ar[m]);
          assert (rd_line_q[m] == rec[m].line[LineW-1:0]);
        end
        if (st[m] == StMem && !rec[m].fwd) assert (in_ar[m] || rd_out_q[m]);
      end

      // Forward copies
      if (u_mem.u_wb.fwd_inflight_q) begin
        assert (32'(u_mem.u_wb.fwd_inflight_mshr_q) < NUM);
        assert (st[u_mem.u_wb.fwd_inflight_mshr_q[EntryW-1:0]] == StMem);
        assert (rec[u_mem.u_wb.fwd_inflight_mshr_q[EntryW-1:0]].fwd);
        assert (!u_mem.u_wb.fwd_valid_q);
      end
      if (u_mem.u_wb.fwd_valid_q) begin
        assert (32'(u_mem.u_wb.fwd_fill_o.mshr) < NUM);
        assert (st[u_mem.u_wb.fwd_fill_o.mshr[EntryW-1:0]] == StMem);
        assert (rec[u_mem.u_wb.fwd_fill_o.mshr[EntryW-1:0]].fwd);
      end
      if (u_mshr.u_issue.req_valid_q && u_mshr.u_issue.mshr_mem_req_o.fwd) begin
        assert (!(u_mem.u_wb.fwd_inflight_q && u_mem.u_wb.fwd_inflight_mshr_q == u_mshr.u_issue.mshr_mem_req_o.idx));
        assert (!(u_mem.u_wb.fwd_valid_q && u_mem.u_wb.fwd_fill_o.mshr == u_mshr.u_issue.mshr_mem_req_o.idx));
      end
      for (int m = 0; m < NUM; m++) begin
        if (st[m] == StMem && rec[m].fwd) begin
          assert ((u_mem.u_wb.fwd_inflight_q &&
              u_mem.u_wb.fwd_inflight_mshr_q == KN_MSHR_W'(m)) ||
              (u_mem.u_wb.fwd_valid_q && u_mem.u_wb.fwd_fill_o.mshr == KN_MSHR_W'(m)));
        end
      end

      // A line read from memory has no tracked write
      for (int i = 0; i < NUM; i++) begin
        for (int t = 0; t < TRK_DEPTH; t++) begin
          if (mv[i] && st[i] >= StMem && !rec[i].fwd && tv[t]) assert (tl[t] != rec[i].line);
        end
      end

      // Tracking table against the memory's view
      assert (trk_q == tv);
      for (int t = 0; t < TRK_DEPTH; t++) begin
        if (tv[t]) assert (tl[t] == line_of(trk_line_q[t]));
        if (aw_done_q[t] || w_done_q[t]) assert (tv[t] && u_mem.u_trk.trk_issued_q[t]);
        if (aw_done_q[t]) assert (!in_aw[t]);
      end
      assert (aw_count <= 2'd2);
      if (u_mem.u_wb.w_valid_q) begin
        assert (tv[w_trk] && u_mem.u_trk.trk_issued_q[w_trk]);
        assert (!w_done_q[w_trk]);
        assert (u_mem.u_wb.w_wb_q == u_mem.u_trk.trk_wb_q[w_trk]);
      end
      assert (u_mem.u_trk.aw_write_q == (aw_rd ^ aw_count[0]));
      if (u_mem.u_trk.aw_late_q) begin
        assert (aw_count != 2'd0 && u_mem.u_trk.aw_late_slot_q == !u_mem.u_trk.aw_write_q);
      end
      for (int t = 0; t < TRK_DEPTH; t++) begin
        if (tv[t]) begin
          assert (u_mem.u_trk.u_aw_ram.array_q[t][KN_PART_W+:KN_LINE_W] == tl[t]);
          assert (u_mem.u_trk.u_b_ram.array_q[t] == tl[t]);
        end
      end
      if (aw_count == 2'd2) assert (aw_slot[0].trk != aw_slot[1].trk);
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < aw_count) begin
          assert (tv[aw_slot[k].trk] && u_mem.u_trk.trk_issued_q[aw_slot[k].trk]);
          assert (aw_slot[k].line == tl[aw_slot[k].trk]);
        end
      end

      // Writes of one line form a chain in allocation order
      for (int t = 0; t < TRK_DEPTH; t++) begin
        if (tv[t] && u_mem.u_trk.trk_waits_q[t]) begin
          assert (tv[tp[t]] && tp[t] != trk_t'(t) && tl[tp[t]] == tl[t]);
          assert (!u_mem.u_trk.trk_youngest_q[tp[t]]);
          assert (older_q[t] == (older_q[tp[t]] | (TRK_DEPTH'(1) << tp[t])));
          assert (!u_mem.u_trk.trk_issued_q[t]);
        end
        if (tv[t] && !u_mem.u_trk.trk_waits_q[t]) assert (older_q[t] == '0);
        for (int u = 0; u < TRK_DEPTH; u++) begin
          if (tv[t] && older_q[t][u]) begin
            assert (tv[u] && u != t && tl[u] == tl[t] && !older_q[u][t]);
          end
          if (tv[t] && tv[u] && u != t && tl[u] == tl[t]) assert (older_q[t][u] || older_q[u][t]);
          if (tv[t] && u_mem.u_trk.trk_youngest_q[t] && tv[u]) assert (!older_q[u][t]);
        end
        if (tv[t] && !u_mem.u_trk.trk_youngest_q[t]) begin
          logic younger;
          younger = 1'b0;
          for (int u = 0; u < TRK_DEPTH; u++) younger |= tv[u] && older_q[u][t];
          assert (younger);
        end
      end
    end
  end
`endif

endmodule
