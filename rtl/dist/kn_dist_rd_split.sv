// AR acceptance and read burst split of one port.
//
// An AR is decoded and queued in the cycle of its handshake, with its ROB
// slots reserved. The queue head then sends one line request per cycle, in
// order of first touch, into the registered read header lane of the slice
// that owns the line, as long as that slice has a read-FIFO credit. A burst
// answered at the port takes one slot and sends nothing.
module kn_dist_rd_split
  import kn_pkg::*;
  import kn_dist_pkg::*;
#(
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES,
    localparam int unsigned RsvW = $clog2(KN_BEATS_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_en_i,

    // AR channel
    input  logic                 ar_valid_i,
    output logic                 ar_ready_o,
    input  logic [  KN_ID_W-1:0] ar_id_i,
    input  logic [KN_ADDR_W-1:0] ar_addr_i,
    input  logic [          7:0] ar_len_i,
    input  logic [          2:0] ar_size_i,
    input  logic [          1:0] ar_burst_i,
    input  logic                 ar_lock_i,
    // The stash and atomic fields mean nothing on a read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [KN_USER_W-1:0] ar_user_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // ROB reservation and slot allocation
    output logic                                   split_rob_rsv_valid_o,
    output logic [        RsvW-1:0]                split_rob_rsv_lines_o,
    input  logic                                   rob_split_rsv_ready_i,
    output logic                                   split_rob_alloc_valid_o,
    output logic                                   split_rob_alloc_first_o,
    output logic                                   split_rob_alloc_last_o,
    output logic                                   split_rob_alloc_err_o,
    output logic [     KN_ID_W-1:0]                split_rob_alloc_id_o,
    output logic [    KN_LEN_W-1:0]                split_rob_alloc_len_o,
    output logic [   KN_LREQ_W-1:0]                split_rob_alloc_index_o,
    output logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0] split_rob_alloc_beat_line_o,
    input  logic [    KN_ROB_W-1:0]                rob_split_alloc_slot_i,

    // Read header lane
    output logic        [NUM_SLICES-1:0] split_slice_rd_valid_o,
    output kn_req_hdr_t                  split_slice_rd_hdr_o,
    input  logic        [NUM_SLICES-1:0] slice_split_rd_credit_i
);

  localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0;
  localparam int unsigned SelW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned QueueDepth = 2;

  // The lane fields of the shared decode only serve writes
  /* verilator lint_off UNUSEDSIGNAL */
  kn_dist_geom_t ar_geom;
  /* verilator lint_on UNUSEDSIGNAL */
  kn_dist_rd_burst_t ar_burst;
  kn_dist_rd_burst_t head;
  logic ar_take;
  logic queue_full;
  logic queue_empty;
  logic pop;

  logic [KN_LREQ_W-1:0] index_q;
  logic [KN_LINE_W-1:0] line;
  logic [SelW-1:0] slice_sel;
  logic [NUM_SLICES-1:0] credit_avail;
  logic send;
  logic alloc;
  logic last;

  logic [NUM_SLICES-1:0] valid_q;
  kn_req_hdr_t hdr_q;

  // Decode
  always_comb begin
    ar_geom = kn_dist_geometry(ar_addr_i[KN_WRAP_W-1:0], ar_len_i, ar_size_i, ar_burst_i);
    ar_burst.id = ar_id_i;
    ar_burst.line = ar_addr_i[KN_ADDR_W-1:KN_OFFS_W];
    ar_burst.len = ar_len_i;
    ar_burst.err = ar_geom.err;
    ar_burst.excl = ar_lock_i && (ar_geom.lines_m1 == '0);
    ar_burst.wrap = ar_geom.wrap;
    ar_burst.run_line = ar_geom.run_line;
    ar_burst.lines_m1 = ar_geom.lines_m1;
    ar_burst.beat_line = ar_geom.beat_line;
    ar_burst.part = ar_user_i[KN_USER_PART_LSB+:KN_PART_W];
    ar_burst.hint = kn_hint_e'(ar_user_i[KN_USER_HINT_LSB+:2]);
  end

  // Accept while the queue has room and four slots are unreserved
  assign ar_ready_o = accept_en_i && !queue_full && rob_split_rsv_ready_i;
  assign ar_take = ar_valid_i && ar_ready_o;
  assign split_rob_rsv_valid_o = ar_take;
  assign split_rob_rsv_lines_o = RsvW'(ar_burst.lines_m1) + RsvW'(1);

  /* verilator lint_off PINCONNECTEMPTY */
  kn_fifo #(
      .WIDTH($bits(kn_dist_rd_burst_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_take),
      .data_i (ar_burst),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(queue_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Split. The slice is hashed from the line address the header carries, so
  // the queue holds no slice per line.
  assign line = kn_dist_line_addr(head.line, head.wrap, head.run_line[index_q], index_q);
  assign slice_sel = SelW'(kn_slice_hash(line, SliceW));

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar slice_index = 0; slice_index < NUM_SLICES; slice_index++) begin : g_credit
    kn_credit_cnt #(
        .DEPTH(KN_REQ_FIFO_DEPTH)
    ) u_credit (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (send && (slice_sel == SelW'(slice_index))),
        .return_i(slice_split_rd_credit_i[slice_index]),
        .avail_o (credit_avail[slice_index]),
        .count_o ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  assign send  = !queue_empty && !head.err && credit_avail[slice_sel];
  assign alloc = send || (!queue_empty && head.err);
  assign last  = (index_q == head.lines_m1);
  assign pop   = alloc && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (alloc) begin
      index_q <= last ? '0 : index_q + 1'b1;
    end
  end

  // Slot allocation
  assign split_rob_alloc_valid_o = alloc;
  assign split_rob_alloc_first_o = (index_q == '0);
  assign split_rob_alloc_last_o = last;
  assign split_rob_alloc_err_o = head.err;
  assign split_rob_alloc_id_o = head.id;
  assign split_rob_alloc_len_o = head.len;
  assign split_rob_alloc_index_o = index_q;
  assign split_rob_alloc_beat_line_o = head.beat_line;

  // Header register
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
      hdr_q.kind <= KN_REQ_READ;
      hdr_q.line <= line;
      hdr_q.part <= head.part;
      hdr_q.hint <= head.hint;
      hdr_q.stash <= 1'b0;
      hdr_q.excl <= head.excl;
      hdr_q.axi_id <= head.id;
      hdr_q.tag <= rob_split_alloc_slot_i;
      hdr_q.amo <= '0;
    end
  end

  assign split_slice_rd_valid_o = valid_q;
  assign split_slice_rd_hdr_o   = hdr_q;

endmodule
