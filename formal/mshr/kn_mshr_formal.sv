// Formal harness of kn_mshr and kn_mem at 4 MSHRs: a tag pipeline that looks
// up in T2, corrects in T3 against T4 and T5 and commits in T4, a fill merge,
// an ingress and an AXI memory, all free within their rules
module kn_mshr_formal
  import kn_pkg::*;
  import kn_mshr_pkg::*;
#(
    parameter int unsigned NUM = 4,
    parameter int unsigned POP_WAIT = 2,
    parameter int unsigned BANK_WAIT = 24,
    parameter int unsigned INVAL_WAIT = 2,
    parameter int unsigned FILL_BOUND = 1 + 1 + KN_SEC_MAX * (POP_WAIT + 1) + 2 + 4 * BANK_WAIT
        + INVAL_WAIT + 2 + NUM
) (
    input logic clk_i,
    // Free inputs
    input logic       op_valid,
    input logic [1:0] op_line,
    input logic       op_evict,
    input logic       op_full,
    input logic       fill_ready,
    input logic       pop,
    input logic       bank_ready,
    input logic       inval_ready,
    input logic       wb_send,
    input logic [1:0] wb_pick,
    input logic       ar_ready,
    input logic       aw_ready,
    input logic       w_ready,
    input logic       r_valid,
    input logic [1:0] r_id,
    input logic       r_err,
    input logic       b_valid,
    input logic [1:0] b_id
);

  localparam int unsigned W = 2;

  logic rst_n = 1'b0;
  always_ff @(posedge clk_i) rst_n <= 1'b1;

  function automatic logic [KN_LINE_W-1:0] line_of(logic [1:0] l);
    return KN_LINE_W'(l);
  endfunction

  // DUT
  logic t2_hit, t2_merging, t2_full, t2_trk_hit, t2_fwd;
  logic [KN_MSHR_W-1:0] t2_idx, alloc_idx, retire_idx, merge_idx;
  logic [KN_MSHR_W:0] t2_free;
  logic [KN_WB_W-1:0] t2_fwd_idx, wb_idx_t4;
  logic [KN_WB_W:0] t2_wb_free;
  logic [KN_MTRK_W-1:0] trk_idx_t4;
  logic [KN_MTRK_W:0] t2_trk_free;
  logic alloc, append, wr_alloc, pin, retire, fill_event, trk_freed;
  logic [KN_LINE_W-1:0] t2_line, retire_line, trk_freed_line;
  kn_mshr_alloc_t alloc_info;
  kn_sec_t sec;
  logic [KN_MSHR_W-1:0] append_idx;
  logic merge_start, sec_valid, sec_last, sec_pop, merge_done, merge_err;
  kn_sec_t sec_out;
  kn_mshr_info_t info;
  logic inval_valid, inval_done;
  kn_pipe_op_t inval_op;
  logic [KN_MSHR_W-1:0] inval_done_idx;
  logic req_valid, req_ready, req_blocked;
  kn_mshr_req_t req;
  logic [KN_MSHR_W-1:0] fill_idx, line_idx;
  logic [KN_LINE_W-1:0] mshr_line;
  logic fill_valid;
  kn_fill_t fill;
  kn_wb_data_t wb;
  logic wb_valid;
  kn_mem_wr_alloc_t wr_info;
  logic awvalid, wvalid, bready, arvalid, rready;
  logic fill_slot_free;
  logic [KN_MEM_ID_W-1:0] awid, arid;
  logic [KN_ADDR_W-1:0] awaddr, araddr;

  kn_mshr #(
      .NUM_SETS   (4),
      .NUM_ENTRIES(NUM)
  ) u_mshr (
      .clk_i(clk_i), .rst_ni(rst_n),
      .tagpipe_mshr_line_t2_i(t2_line), .mshr_tagpipe_hit_t2_o(t2_hit),
      .mshr_tagpipe_idx_t2_o(t2_idx), .mshr_tagpipe_no_alloc_t2_o(),
      .mshr_tagpipe_wr_reserved_t2_o(), .mshr_tagpipe_merging_t2_o(t2_merging),
      .mshr_tagpipe_sec_full_t2_o(t2_full), .mshr_tagpipe_pending_ways_t2_o(),
      .mshr_tagpipe_pending_info_t2_o(), .mshr_tagpipe_free_count_t2_o(t2_free),
      .tagpipe_mshr_alloc_t4_i(alloc), .tagpipe_mshr_alloc_info_t4_i(alloc_info),
      .tagpipe_mshr_append_t4_i(append), .tagpipe_mshr_append_idx_t4_i(append_idx),
      .tagpipe_mshr_sec_t4_i(sec), .mshr_tagpipe_alloc_idx_t4_o(alloc_idx),
      .tagpipe_mshr_inval_done_t4_i(inval_done), .tagpipe_mshr_inval_idx_t4_i(inval_done_idx),
      .mshr_tagpipe_retire_o(retire), .mshr_tagpipe_retire_idx_o(retire_idx),
      .mshr_tagpipe_retire_line_o(retire_line),
      .data_mshr_merge_start_i(merge_start), .data_mshr_merge_idx_i(merge_idx),
      .mshr_data_info_o(info), .mshr_data_sec_valid_o(sec_valid), .mshr_data_sec_o(sec_out),
      .mshr_data_sec_last_o(sec_last), .data_mshr_sec_pop_i(sec_pop),
      .data_mshr_merge_done_i(merge_done), .data_mshr_merge_err_i(merge_err),
      .mshr_ingress_inval_valid_o(inval_valid), .mshr_ingress_inval_op_o(inval_op),
      .ingress_mshr_inval_ready_i(inval_ready),
      .mshr_mem_req_valid_o(req_valid), .mshr_mem_req_o(req),
      .mem_mshr_req_ready_i(req_ready), .mem_mshr_req_blocked_i(req_blocked),
      .mem_mshr_fill_i(fill_event), .mem_mshr_fill_idx_i(fill_idx),
      .mem_mshr_trk_freed_i(trk_freed), .mem_mshr_trk_freed_line_i(trk_freed_line),
      .mem_mshr_line_idx_i(line_idx), .mshr_mem_line_o(mshr_line)
  );

  kn_mem #(
      .NUM_SETS (4),
      .WB_DEPTH (2),
      .TRK_DEPTH(4)
  ) u_mem (
      .clk_i(clk_i), .rst_ni(rst_n),
      .tagpipe_mem_line_t2_i(t2_line), .mem_tagpipe_wb_hit_t2_o(),
      .mem_tagpipe_wb_fwd_t2_o(t2_fwd), .mem_tagpipe_wb_fwd_idx_t2_o(t2_fwd_idx),
      .mem_tagpipe_trk_hit_t2_o(t2_trk_hit), .mem_tagpipe_wb_free_count_t2_o(t2_wb_free),
      .mem_tagpipe_trk_free_count_t2_o(t2_trk_free),
      .tagpipe_mem_wr_alloc_t4_i(wr_alloc), .tagpipe_mem_wr_alloc_info_t4_i(wr_info),
      .mem_tagpipe_wb_idx_t4_o(wb_idx_t4), .mem_tagpipe_trk_idx_t4_o(trk_idx_t4),
      .tagpipe_mem_fwd_pin_t4_i(pin), .tagpipe_mem_fwd_pin_idx_t4_i(alloc_info.fwd_idx),
      .mem_tagpipe_fill_o(fill_event), .mem_tagpipe_wb_freed_o(),
      .mem_tagpipe_trk_freed_o(trk_freed), .mem_tagpipe_trk_freed_line_o(trk_freed_line),
      .data_mem_wb_valid_i(wb_valid), .data_mem_wb_i(wb),
      .mem_data_fill_valid_o(fill_valid), .mem_data_fill_o(fill),
      .data_mem_fill_ready_i(fill_ready && fill_slot_free),
      .m_axi_awvalid_o(awvalid), .m_axi_awready_i(aw_ready), .m_axi_awid_o(awid),
      .m_axi_awaddr_o(awaddr), .m_axi_awlen_o(), .m_axi_awsize_o(), .m_axi_awburst_o(),
      .m_axi_awcache_o(), .m_axi_awprot_o(),
      .m_axi_wvalid_o(wvalid), .m_axi_wready_i(w_ready), .m_axi_wdata_o(), .m_axi_wstrb_o(),
      .m_axi_wlast_o(),
      .m_axi_bvalid_i(b_valid), .m_axi_bready_o(bready), .m_axi_bid_i(KN_MEM_ID_W'(b_id)),
      .m_axi_bresp_i(2'b00),
      .m_axi_arvalid_o(arvalid), .m_axi_arready_i(ar_ready), .m_axi_arid_o(arid),
      .m_axi_araddr_o(araddr), .m_axi_arlen_o(), .m_axi_arsize_o(), .m_axi_arburst_o(),
      .m_axi_arcache_o(), .m_axi_arprot_o(),
      .m_axi_rvalid_i(r_valid), .m_axi_rready_o(rready), .m_axi_rid_i(KN_MEM_ID_W'(r_id)),
      .m_axi_rdata_i('0), .m_axi_rresp_i(r_err ? 2'b10 : 2'b00), .m_axi_rlast_i(1'b1),
      .mem_maint_trk_busy_o(),
      .csr_stat_req_i(1'b0), .csr_stat_req_info_i('0), .mem_csr_stat_valid_o(),
      .mem_csr_stat_data_o(), .mem_err_valid_o(), .mem_err_o(), .err_mem_ready_i(1'b1),
      .mshr_mem_req_valid_i(req_valid), .mshr_mem_req_i(req),
      .mem_mshr_req_ready_o(req_ready), .mem_mshr_req_blocked_o(req_blocked),
      .mem_mshr_fill_idx_o(fill_idx), .mem_mshr_line_idx_o(line_idx),
      .mshr_mem_line_i(mshr_line)
  );

  // Tag pipeline: T2 lookup, T3 correction, T4 commit, T5 record
  typedef struct packed {
    logic valid;
    logic evict;
    logic [1:0] line;
    logic hit;
    logic [1:0] idx;
    logic merging;
    logic full;
    logic trk_hit;
    logic fwd;
    logic [KN_WB_W-1:0] fwd_idx;
    logic [2:0] mshr_free;
    logic [2:0] wb_free;
    logic [2:0] trk_free;
  } stage_t;

  typedef struct packed {
    logic alloc;
    logic append;
    logic wr;
    logic [1:0] line;
    logic [1:0] idx;
    logic fwd;
    logic [KN_WB_W-1:0] fwd_idx;
    logic wait_wb;
  } commit_t;

  stage_t t3_q;
  commit_t t4_q, t5_q;
  commit_t t3_decision;
  logic [1:0] t4_alloc_idx_q;

  assign t2_line = line_of(op_line);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      t3_q <= '0;
    end else begin
      t3_q.valid <= op_valid;
      t3_q.evict <= op_evict;
      t3_q.line <= op_line;
      t3_q.hit <= t2_hit;
      t3_q.idx <= t2_idx[1:0];
      t3_q.merging <= t2_merging;
      t3_q.full <= t2_full;
      t3_q.trk_hit <= t2_trk_hit;
      t3_q.fwd <= t2_fwd;
      t3_q.fwd_idx <= t2_fwd_idx;
      t3_q.mshr_free <= t2_free[2:0];
      t3_q.wb_free <= t2_wb_free[2:0];
      t3_q.trk_free <= t2_trk_free[2:0];
    end
  end

  // T3 decision with the corrections
  always_comb begin
    logic hit;
    logic [1:0] idx;
    logic merging;
    logic tracked;
    logic fwd;
    logic [2:0] allocs;
    logic [2:0] wr_allocs;
    logic appended;
    hit = t3_q.hit;
    idx = t3_q.idx;
    merging = t3_q.merging;
    tracked = t3_q.trk_hit;
    fwd = t3_q.fwd;
    appended = 1'b0;
    allocs = 3'(t4_q.alloc) + 3'(t5_q.alloc);
    wr_allocs = 3'(t4_q.wr) + 3'(t5_q.wr);
    if (t5_q.alloc && t5_q.line == t3_q.line) begin
      hit = 1'b1;
      idx = t5_q.idx;
      merging = 1'b0;
    end
    if (t4_q.alloc && t4_q.line == t3_q.line) begin
      hit = 1'b1;
      idx = alloc_idx[1:0];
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
      // A list that looked full, or got an append since T2, replays here
      t3_decision.append = !merging && !t3_q.full && !appended;
      t3_decision.idx = idx;
    end else if (t3_q.valid) begin
      t3_decision.alloc = t3_q.mshr_free > allocs;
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
      t5_q.idx <= t4_q.alloc ? alloc_idx[1:0] : t4_q.idx;
    end
  end

  always_comb begin
    alloc_info = '0;
    alloc_info.line = line_of(t4_q.line);
    alloc_info.fwd = t4_q.fwd;
    alloc_info.fwd_idx = t4_q.fwd_idx;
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

  // Write-back data for allocated entries
  logic [1:0] wb_wants_q;
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      wb_wants_q <= '0;
    end else begin
      if (wb_valid) wb_wants_q[wb.wb_idx[0]] <= 1'b0;
      if (wr_alloc) wb_wants_q[wb_idx_t4[0]] <= 1'b1;
    end
  end
  assign wb_valid = wb_send && wb_wants_q[wb_pick[0]];
  assign wb.wb_idx = KN_WB_W'(wb_pick[0]);
  assign wb.data = '0;
  assign wb.strb = wb_pick[1] ? '1 : 64'h1;

  // Fill merge: a fill buffer, the walk, up to four closed lists
  logic fill_buf_q;
  logic [1:0] fill_buf_idx_q;
  logic fill_buf_err_q;
  logic walking_q;
  logic walk_err_q;
  logic [2:0] closed_q;
  logic [7:0] bank_wait_q;
  logic [7:0] pop_wait_q;
  logic [3:0] closed_err_q;
  logic closing;

  assign fill_slot_free = !fill_buf_q;
  assign closing = sec_pop && sec_last;
  assign merge_start = fill_buf_q && (!walking_q || closing) && closed_q < 3'd4;
  assign merge_idx = KN_MSHR_W'(fill_buf_idx_q);
  assign sec_pop = sec_valid && (pop || pop_wait_q >= 8'(POP_WAIT));
  assign merge_done = closed_q != '0 && (bank_ready || bank_wait_q >= 8'(BANK_WAIT));
  assign merge_err = closed_err_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      fill_buf_q <= 1'b0;
      fill_buf_idx_q <= '0;
      fill_buf_err_q <= 1'b0;
      walking_q <= 1'b0;
      walk_err_q <= 1'b0;
      closed_q <= '0;
      closed_err_q <= '0;
      bank_wait_q <= '0;
      pop_wait_q <= '0;
    end else begin
      if (merge_start) begin
        fill_buf_q <= 1'b0;
      end
      if (fill_valid && fill_ready && fill_slot_free) begin
        fill_buf_q <= 1'b1;
        fill_buf_idx_q <= fill.mshr[1:0];
        fill_buf_err_q <= fill.resp != KN_RESP_OKAY;
      end
      if (closing) begin
        walking_q <= 1'b0;
      end
      if (merge_start) begin
        walking_q <= 1'b1;
        walk_err_q <= fill_buf_err_q;
      end
      closed_q <= closed_q + 3'(closing) - 3'(merge_done);
      if (merge_done && closing) begin
        closed_err_q <= (closed_err_q >> 1) | (4'(walk_err_q) << (closed_q - 3'd1));
      end else if (merge_done) begin
        closed_err_q <= closed_err_q >> 1;
      end else if (closing) begin
        closed_err_q <= closed_err_q | (4'(walk_err_q) << closed_q);
      end
      bank_wait_q <= (closed_q != '0 && !merge_done) ? bank_wait_q + 8'd1 : 8'd0;
      pop_wait_q <= (sec_valid && !sec_pop) ? pop_wait_q + 8'd1 : 8'd0;
    end
  end

  // Ingress takes the invalidation, which commits in T4 a cycle later
  logic inval_wait_q;
  logic [7:0] inval_age_q;
  logic inval_commit_q;
  logic [KN_MSHR_W-1:0] inval_commit_idx_q;
  logic inval_take;
  assign inval_take = inval_valid && (inval_ready || inval_age_q >= 8'(INVAL_WAIT));
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      inval_age_q <= '0;
      inval_commit_q <= 1'b0;
      inval_commit_idx_q <= '0;
    end else begin
      inval_age_q <= (inval_valid && !inval_take) ? inval_age_q + 8'd1 : 8'd0;
      inval_commit_q <= inval_take;
      inval_commit_idx_q <= inval_op.mshr;
    end
  end
  assign inval_done = inval_commit_q;
  assign inval_done_idx = inval_commit_idx_q;

  // Memory: ghost tables of outstanding reads and tracked writes
  logic [NUM-1:0] rd_out_q;
  logic [1:0] rd_line_q[NUM];
  logic [3:0] aw_done_q, w_done_q, trk_q;
  logic [1:0] trk_line_q[4];
  logic [3:0] older_q[4];
  logic [1:0] w_order_q[4];
  logic [2:0] w_count_q;
  logic ar_fire, aw_fire, w_fire, r_fire, b_fire;

  assign ar_fire = arvalid && ar_ready;
  assign aw_fire = awvalid && aw_ready;
  assign w_fire = wvalid && w_ready;
  assign r_fire = r_valid && rready;
  assign b_fire = b_valid && bready;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      aw_done_q <= '0;
      w_done_q <= '0;
      trk_q <= '0;
      w_count_q <= '0;
      for (int t = 0; t < 4; t++) older_q[t] <= '0;
    end else begin
      if (r_fire) rd_out_q[r_id] <= 1'b0;
      if (ar_fire) begin
        rd_out_q[arid[1:0]] <= 1'b1;
        rd_line_q[arid[1:0]] <= araddr[7:6];
      end
      if (b_fire) begin
        trk_q[b_id] <= 1'b0;
        aw_done_q[b_id] <= 1'b0;
        w_done_q[b_id] <= 1'b0;
        for (int t = 0; t < 4; t++) older_q[t][b_id] <= 1'b0;
      end
      if (aw_fire) aw_done_q[awid[1:0]] <= 1'b1;
      if (wr_alloc) begin
        trk_q[trk_idx_t4[1:0]] <= 1'b1;
        trk_line_q[trk_idx_t4[1:0]] <= t4_q.line;
        for (int t = 0; t < 4; t++) begin
          older_q[trk_idx_t4[1:0]][t] <= trk_q[t] && trk_line_q[t] == t4_q.line &&
              !(b_fire && b_id == 2'(t));
        end
      end
      // W beats follow AW order
      if (aw_fire && !(w_fire && w_count_q == 3'd0)) begin
        w_order_q[w_count_q[1:0] - 2'(w_fire)] <= awid[1:0];
      end
      if (w_fire) begin
        for (int k = 0; k < 3; k++) w_order_q[k] <= w_order_q[k+1];
        w_done_q[(w_count_q == 3'd0) ? awid[1:0] : w_order_q[0]] <= 1'b1;
      end
      w_count_q <= w_count_q + 3'(aw_fire) - 3'(w_fire);
    end
  end

  // The memory answers only what it was asked, holding valid until ready
  always_comb begin
    if (rst_n) begin
      assume (!r_valid || rd_out_q[r_id]);
      assume (!b_valid || (aw_done_q[b_id] && w_done_q[b_id]));
      assume (!w_fire || aw_done_q != '0 || aw_fire || w_count_q != '0);
    end
  end

  // Ghost MSHR table from the commit and retire ports
  logic [NUM-1:0] ghost_valid_q;
  logic [1:0] ghost_line_q[NUM];
  logic [NUM-1:0] filled_q;
  logic [7:0] age_q[NUM];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ghost_valid_q <= '0;
      filled_q <= '0;
      for (int i = 0; i < NUM; i++) age_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM; i++) begin
        age_q[i] <= filled_q[i] ? age_q[i] + 8'd1 : 8'd0;
      end
      if (retire) begin
        ghost_valid_q[retire_idx[1:0]] <= 1'b0;
        filled_q[retire_idx[1:0]] <= 1'b0;
      end
      if (fill_event) filled_q[fill_idx[1:0]] <= 1'b1;
      if (alloc) begin
        ghost_valid_q[alloc_idx[1:0]] <= 1'b1;
        ghost_line_q[alloc_idx[1:0]] <= t4_q.line;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // One MSHR per line (entries awaiting their retire event included)
      for (int i = 0; i < NUM; i++) begin
        for (int j = i + 1; j < NUM; j++) begin
          assert (!(ghost_valid_q[i] && ghost_valid_q[j] &&
              ghost_line_q[i] == ghost_line_q[j]));
        end
      end
      // No read passes an older write to its line
      if (ar_fire) begin
        for (int t = 0; t < 4; t++) begin
          assert (!(trk_q[t] && trk_line_q[t] == araddr[7:6]));
        end
      end
      if (aw_fire) begin
        assert (older_q[awid[1:0]] == '0);
        for (int m = 0; m < NUM; m++) begin
          assert (!(rd_out_q[m] && rd_line_q[m] == awaddr[7:6]));
        end
      end
      // Bounded retirement after the fill handshake
      for (int i = 0; i < NUM; i++) begin
        assert (32'(age_q[i]) <= FILL_BOUND);
      end
    end
  end

endmodule
