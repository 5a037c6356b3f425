// AW acceptance, W gathering and write line requests of one port.
//
// An AW takes a tracker entry in the cycle of its handshake and is queued.
// The W beats of the queue head are merged into a line register; the beat
// that ends a line is taken only when the line's slice has a write and a data
// credit, and that same cycle loads the header and the merged line into the
// write lane. Bursts answered at the port take their W beats and send
// nothing.
module kn_dist_wr_split
  import kn_pkg::*;
  import kn_dist_pkg::*;
#(
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES,
    parameter bit IO_PORT = 1'b0,
    localparam int unsigned LinesW = $clog2(KN_BEATS_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_en_i,

    // AW channel
    input  logic                 aw_valid_i,
    output logic                 aw_ready_o,
    input  logic [  KN_ID_W-1:0] aw_id_i,
    input  logic [KN_ADDR_W-1:0] aw_addr_i,
    input  logic [          7:0] aw_len_i,
    input  logic [          2:0] aw_size_i,
    input  logic [          1:0] aw_burst_i,
    input  logic                 aw_lock_i,
    input  logic [KN_USER_W-1:0] aw_user_i,

    // W channel
    input  logic                 w_valid_i,
    output logic                 w_ready_o,
    input  logic [KN_DATA_W-1:0] w_data_i,
    input  logic [KN_STRB_W-1:0] w_strb_i,

    // Tracker
    input  logic                     trk_split_avail_i,
    input  logic     [KN_WTRK_W-1:0] trk_split_idx_i,
    output logic                     split_trk_alloc_valid_o,
    output logic     [  KN_ID_W-1:0] split_trk_alloc_id_o,
    output logic     [   LinesW-1:0] split_trk_alloc_lines_o,
    output kn_resp_e                 split_trk_alloc_resp_o,
    output logic                     split_trk_alloc_atomic_o,
    output logic                     split_trk_wdone_valid_o,
    output logic     [KN_WTRK_W-1:0] split_trk_wdone_idx_o,

    // Write header and data lanes
    output logic        [NUM_SLICES-1:0] split_slice_wr_valid_o,
    output kn_req_hdr_t                  split_slice_wr_hdr_o,
    output kn_wdata_t                    split_slice_wr_data_o,
    input  logic        [NUM_SLICES-1:0] slice_split_wr_credit_i,
    input  logic        [NUM_SLICES-1:0] slice_split_wdata_credit_i
);

  localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam int unsigned SelW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned QueueDepth = 2;

  kn_dist_geom_t aw_geom;
  kn_dist_wr_burst_t aw_burst;
  logic [KN_AMO_OP_W-1:0] aw_op;
  logic aw_atomic;
  logic aw_amo_bad;
  logic aw_take;
  logic queue_full;
  logic queue_empty;
  kn_dist_wr_burst_t head;
  logic pop;

  logic [KN_LEN_W-1:0] beat_q;
  logic [KN_LREQ_W-1:0] beat;
  logic [KN_LREQ_W-1:0] beat_line;
  logic [KN_LINE_W-1:0] line;
  logic [SelW-1:0] slice_sel;
  logic [NUM_SLICES-1:0] wr_avail;
  logic [NUM_SLICES-1:0] data_avail;
  logic head_local;
  logic beat_ends;
  logic w_take;
  logic beat_last;
  logic send;

  logic [KN_STRB_W-1:0] lane_mask;
  logic [KN_STRB_W-1:0] beat_strb;
  logic [KN_STRB_W-1:0] merged_strb;
  logic [KN_DATA_W-1:0] merged_data;

  logic [KN_STRB_W-1:0] gather_strb_q;

  logic [NUM_SLICES-1:0] valid_q;
  kn_req_hdr_t hdr_q;
  kn_wdata_t data_q;

  // Decode
  always_comb begin
    aw_geom = kn_dist_geometry(aw_addr_i[KN_WRAP_W-1:0], aw_len_i, aw_size_i, aw_burst_i);
    aw_op = aw_user_i[KN_USER_AMO_LSB+:KN_AMO_OP_W];
    aw_atomic = (aw_op != '0);
    aw_amo_bad = aw_atomic && kn_dist_amo_bad(aw_op, aw_len_i, aw_size_i, aw_burst_i, aw_lock_i,
                                              aw_addr_i[KN_OFFS_W-1:0]);

    aw_burst.id = aw_id_i;
    aw_burst.trk = trk_split_idx_i;
    aw_burst.line = aw_addr_i[KN_ADDR_W-1:KN_OFFS_W];
    aw_burst.len = aw_len_i;
    aw_burst.err = aw_geom.err || aw_amo_bad;
    aw_burst.local_ok = aw_lock_i && !aw_atomic && (aw_geom.lines_m1 != '0);
    aw_burst.excl = aw_lock_i && !aw_atomic && (aw_geom.lines_m1 == '0);
    aw_burst.kind = aw_atomic ? KN_REQ_ATOMIC : KN_REQ_WRITE;
    aw_burst.amo.op = kn_amo_op_e'(aw_op);
    aw_burst.amo.dw = (aw_op == KN_AMO_OP_W'(KN_AMO_CAS)) ? (aw_size_i == 3'd4)
        : (aw_size_i == 3'd3);
    aw_burst.amo.offset = aw_addr_i[KN_OFFS_W-1:0];
    aw_burst.wrap = aw_geom.wrap;
    aw_burst.run_line = aw_geom.run_line;
    aw_burst.beat_line = aw_geom.beat_line;
    aw_burst.beat_lo = aw_geom.beat_lo;
    aw_burst.beat_hi = aw_geom.beat_hi;
    aw_burst.beat_end = aw_geom.beat_end;
    aw_burst.part = aw_user_i[KN_USER_PART_LSB+:KN_PART_W];
    aw_burst.hint = kn_hint_e'(aw_user_i[KN_USER_HINT_LSB+:2]);
    aw_burst.stash = IO_PORT && aw_user_i[KN_USER_STASH_BIT] && !aw_atomic;
  end

  // Accept while the queue has room and a tracker entry is free
  assign aw_ready_o = accept_en_i && !queue_full && trk_split_avail_i;
  assign aw_take = aw_valid_i && aw_ready_o;

  assign split_trk_alloc_valid_o = aw_take;
  assign split_trk_alloc_id_o = aw_id_i;
  assign split_trk_alloc_lines_o = (aw_burst.err || aw_burst.local_ok) ? '0 :
      LinesW'(aw_geom.lines_m1) + LinesW'(1);
  assign split_trk_alloc_resp_o = aw_burst.err ? KN_RESP_SLVERR : KN_RESP_OKAY;
  assign split_trk_alloc_atomic_o = aw_atomic && !aw_burst.err;

  /* verilator lint_off PINCONNECTEMPTY */
  kn_fifo #(
      .WIDTH($bits(kn_dist_wr_burst_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_take),
      .data_i (aw_burst),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(queue_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Current beat
  assign beat = beat_q[KN_LREQ_W-1:0];
  assign beat_line = head.beat_line[beat];
  assign line = kn_dist_line_addr(head.line, head.wrap, head.run_line[beat_line], beat_line);
  assign slice_sel = SelW'(kn_slice_hash(line, SliceW));
  assign head_local = head.err || head.local_ok;
  assign beat_ends = head.beat_end[beat];
  assign beat_last = (beat_q == head.len);

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar slice_index = 0; slice_index < NUM_SLICES; slice_index++) begin : g_credit
    kn_credit_cnt #(
        .DEPTH(KN_REQ_FIFO_DEPTH)
    ) u_wr_credit (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (send && (slice_sel == SelW'(slice_index))),
        .return_i(slice_split_wr_credit_i[slice_index]),
        .avail_o (wr_avail[slice_index]),
        .count_o ()
    );

    kn_credit_cnt #(
        .DEPTH(KN_WDATA_BUF_DEPTH)
    ) u_data_credit (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (send && (slice_sel == SelW'(slice_index))),
        .return_i(slice_split_wdata_credit_i[slice_index]),
        .avail_o (data_avail[slice_index]),
        .count_o ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  assign w_ready_o = accept_en_i && !queue_empty
      && (head_local || !beat_ends || (wr_avail[slice_sel] && data_avail[slice_sel]));
  assign w_take = w_valid_i && w_ready_o;
  assign send = w_take && !head_local && beat_ends;
  assign pop = w_take && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_take) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  assign split_trk_wdone_valid_o = pop;
  assign split_trk_wdone_idx_o   = head.trk;

  // Byte lanes of the beat; an atomic ignores WSTRB
  always_comb begin
    for (int unsigned lane = 0; lane < KN_STRB_W; lane++) begin
      lane_mask[lane] = (KN_LANE_END_W'(lane) >= KN_LANE_END_W'(head.beat_lo[beat]))
          && (KN_LANE_END_W'(lane) < head.beat_hi[beat]);
    end
  end

  assign beat_strb   = ((head.kind == KN_REQ_ATOMIC) ? '1 : w_strb_i) & lane_mask;
  assign merged_strb = gather_strb_q | beat_strb;

  always_comb begin
    for (int unsigned lane = 0; lane < KN_STRB_W; lane++) begin
      merged_data[lane*8+:8] = beat_strb[lane] ? w_data_i[lane*8+:8] : data_q.data[lane*8+:8];
    end
  end

  // Gathered strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_strb_q <= '0;
    end else if (w_take && !head_local) begin
      gather_strb_q <= beat_ends ? '0 : merged_strb;
    end
  end

  // Lane registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= '0;
      if (send) valid_q[slice_sel] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      hdr_q.kind <= head.kind;
      hdr_q.line <= line;
      hdr_q.part <= head.part;
      hdr_q.hint <= head.hint;
      hdr_q.stash <= head.stash;
      hdr_q.excl <= head.excl;
      hdr_q.axi_id <= head.id;
      hdr_q.tag <= KN_RSP_TAG_W'(head.trk);
      hdr_q.amo <= (head.kind == KN_REQ_ATOMIC) ? head.amo : '0;
      data_q.strb <= merged_strb;
    end
  end

  // The data lane register also gathers the beats of a line. The slice takes
  // a flit at the end of its valid cycle, so the register can gather the next
  // line from that cycle on. Bytes outside gather_strb_q are stale.
  always_ff @(posedge clk_i) begin
    if (w_take && !head_local) begin
      data_q.data <= merged_data;
    end
  end

  assign split_slice_wr_valid_o = valid_q;
  assign split_slice_wr_hdr_o   = hdr_q;
  assign split_slice_wr_data_o  = data_q;

endmodule
