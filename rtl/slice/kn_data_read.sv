// Read stage of the data array. The row read by the bank is checked and
// corrected granule by granule; reads are answered, partial write and atomic
// hits acknowledged, and victim, clean and write-around lines copied toward
// the write-back buffer. Errors go to the event FIFO and single-bit errors of
// rows that stay in the array ask for a correction. The issue keeps an entry
// of both FIFOs for every read in flight, and a correction that finds the
// ingress FIFO full waits in a local slot that the issue serves itself.
module kn_data_read
  import kn_pkg::*;
  import kn_data_pkg::*;
#(
    parameter int unsigned FILL_SLOTS = KN_FILL_QUEUE_DEPTH,
    localparam int unsigned SlotW = $clog2(FILL_SLOTS),
    localparam int unsigned ErrCountW = $clog2(KN_ERR_FIFO_DEPTH + 1),
    localparam int unsigned FixCountW = $clog2(KN_FIX_FIFO_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       rd_valid_i,
    // The bank and the entries kept by the issue are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_data_rd_t                rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [KN_ROW_W-1:0] row_i,
    input kn_wdata_t                  wdata_i,

    // Line and errors for the modify stage
    output logic [KN_DATA_W-1:0] data_o,
    output logic [ KN_GRANS-1:0] double_o,

    // Answers
    output logic         rsp_valid_o,
    output kn_rsp_data_t rsp_o,
    output logic         ack_valid_o,
    output kn_rsp_ack_t  ack_o,

    // Write-back copies, and the merged lines of no-allocate fills
    input  logic        [FILL_SLOTS-1:0] slot_wb_i,
    input  logic        [     SlotW-1:0] slot_head_i,
    input  kn_wb_data_t                  send_line_i,
    output logic                         wb_send_o,
    output logic        [     SlotW-1:0] wb_send_idx_o,
    output logic                         wb_valid_o,
    output kn_wb_data_t                  wb_o,

    // Error events
    output logic                    err_valid_o,
    output kn_err_t                 err_o,
    input  logic                    err_ready_i,
    output logic    [ErrCountW-1:0] err_count_o,

    // Correction requests toward ingress and the local slot
    output logic                         fix_valid_o,
    output kn_data_fix_t                 fix_o,
    input  logic                         fix_ready_i,
    output logic         [FixCountW-1:0] fix_count_o,
    output logic                         local_valid_o,
    output kn_data_fix_t                 local_o,
    input  logic                         local_take_i
);

  localparam int unsigned GranBytes = KN_GRAN_W / 8;

  function automatic logic [KN_STRB_W-1:0] granule_strb(input logic [KN_GRANS-1:0] granules);
    logic [KN_STRB_W-1:0] strb;
    for (int unsigned g = 0; g < KN_GRANS; g++) begin
      strb[g*GranBytes+:GranBytes] = {GranBytes{granules[g]}};
    end
    return strb;
  endfunction

  function automatic logic [2:0] lowest(input logic [KN_GRANS-1:0] granules);
    logic [2:0] index;
    index = '0;
    for (int g = KN_GRANS - 1; g >= 0; g--) begin
      if (granules[g]) index = 3'(g);
    end
    return index;
  endfunction

  // ECC check and correction
  logic [KN_DATA_W-1:0] rd_data;
  logic [KN_GRANS-1:0] rd_single;
  logic [KN_GRANS-1:0] rd_double;
  logic rd_checked;
  logic rd_any_single;
  logic rd_any_double;
  logic rd_atomic;
  logic [KN_GRANS-1:0] rd_touched;
  logic [KN_GRANS-1:0] rd_covered;
  logic [$clog2(KN_GRANS)-1:0] rd_amo_gran;
  logic [KN_GRAN_W-1:0] rd_amo_old;

  kn_data_row_dec u_dec (
      .row_i   (row_i),
      .data_o  (rd_data),
      .single_o(rd_single),
      .double_o(rd_double)
  );

  assign data_o = rd_data;
  assign double_o = rd_double;

  // A read whose set lost a tag to an uncorrectable error reads no row and
  // gets SLVERR
  assign rd_checked = rd_valid_i && (rd_i.dop != KN_DOP_WRITE_AROUND) && !rd_i.op.fix_tag;
  assign rd_any_single = rd_checked && (rd_single != '0);
  assign rd_any_double = rd_checked && (rd_double != '0);
  assign rd_atomic = rd_i.op.amo.op != KN_AMO_NONE;

  always_comb begin
    for (int unsigned g = 0; g < KN_GRANS; g++) begin
      rd_touched[g] = |wdata_i.strb[g*GranBytes+:GranBytes];
      rd_covered[g] = &wdata_i.strb[g*GranBytes+:GranBytes];
    end
  end

  // Old value of an atomic, zero-extended for 32-bit operands
  assign rd_amo_gran = rd_i.op.amo.offset[KN_OFFS_W-1:3];
  always_comb begin
    rd_amo_old = rd_data[rd_amo_gran*KN_GRAN_W+:KN_GRAN_W];
    if (!rd_i.op.amo.dw) begin
      rd_amo_old = rd_i.op.amo.offset[2] ? {32'd0, rd_amo_old[63:32]} : {32'd0, rd_amo_old[31:0]};
    end
  end

  // Read answer
  assign rsp_valid_o = rd_valid_i && (rd_i.dop == KN_DOP_READ);
  assign rsp_o.port = rd_i.op.port;
  assign rsp_o.slot = rd_i.op.tag[KN_ROB_W-1:0];
  assign rsp_o.resp = (rd_any_double || rd_i.op.fix_tag) ? KN_RESP_SLVERR
      : rd_i.op.excl_ok ? KN_RESP_EXOKAY : KN_RESP_OKAY;
  assign rsp_o.data = rd_i.op.fix_tag ? '0 : rd_data;

  // Late acknowledgement of a partial write hit or an atomic hit
  always_comb begin
    ack_valid_o = rd_valid_i && rd_i.rmw && (rd_i.dop == KN_DOP_RMW)
        && (rd_atomic || rd_i.op.ack_late);
    ack_o.port = rd_i.op.port;
    ack_o.idx = rd_i.op.tag[KN_WTRK_W-1:0];
    ack_o.amo_data = '0;
    if (rd_atomic) begin
      ack_o.resp = rd_double[rd_amo_gran] ? KN_RESP_SLVERR : KN_RESP_OKAY;
      ack_o.amo_data = rd_double[rd_amo_gran] ? '0 : rd_amo_old;
    end else if ((rd_double & rd_touched & ~rd_covered) != '0) begin
      ack_o.resp = KN_RESP_SLVERR;
    end else begin
      ack_o.resp = rd_i.op.excl_ok ? KN_RESP_EXOKAY : KN_RESP_OKAY;
    end
  end

  // Victim, clean and write-around copies, or a no-allocate merge
  logic wb_valid_q;
  kn_wb_data_t wb_q;
  logic rd_wb;

  assign rd_wb = rd_valid_i && ((rd_i.dop == KN_DOP_VICTIM) || (rd_i.dop == KN_DOP_CLEAN)
      || (rd_i.dop == KN_DOP_WRITE_AROUND));

  always_comb begin
    wb_send_o = 1'b0;
    wb_send_idx_o = '0;
    for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head_i + SlotW'(k);
      if (slot_wb_i[i] && !rd_wb && !wb_send_o) begin
        wb_send_o = 1'b1;
        wb_send_idx_o = i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= rd_wb || wb_send_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_wb) begin
      wb_q.wb_idx <= rd_i.op.wb_idx;
      if (rd_i.dop == KN_DOP_WRITE_AROUND) begin
        wb_q.data <= wdata_i.data;
        wb_q.strb <= wdata_i.strb;
      end else begin
        wb_q.data <= rd_data;
        wb_q.strb <= ~granule_strb(rd_double);
      end
    end else if (wb_send_o) begin
      wb_q.wb_idx <= send_line_i.wb_idx;
      wb_q.data   <= send_line_i.data;
      wb_q.strb   <= send_line_i.strb;
    end
  end

  assign wb_valid_o = wb_valid_q;
  assign wb_o = wb_q;

  // Error events. The record names the lowest granule of its own kind.
  logic err_push;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic err_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic err_empty;
  kn_err_t err_event;

  always_comb begin
    err_event.kind = rd_any_double ? KN_ERR_DATA_UE : KN_ERR_DATA_CE;
    err_event.set = rd_i.op.set;
    err_event.way = rd_i.op.way;
    err_event.line = rd_i.op.line;
    err_event.granule = rd_any_double ? lowest(rd_double) : lowest(rd_single);
    err_event.scrub = (rd_i.dop == KN_DOP_SCRUB);
    err_event.resp = rd_any_double ? KN_RESP_SLVERR : KN_RESP_OKAY;
  end

  // The correction's own reread found what its request already reported
  assign err_push = (rd_any_single || rd_any_double) && (rd_i.dop != KN_DOP_ECC_FIX);

  kn_fifo #(
      .WIDTH($bits(kn_err_t)),
      .DEPTH(KN_ERR_FIFO_DEPTH)
  ) u_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (err_push),
      .data_i (err_event),
      .full_o (err_full),
      .pop_i  (err_ready_i && !err_empty),
      .data_o (err_o),
      .empty_o(err_empty),
      .count_o(err_count_o)
  );

  assign err_valid_o = !err_empty;

  // Correction requests
  logic fix_push;
  logic fix_full;
  logic fix_empty;
  kn_data_fix_t fix_request;
  logic local_valid_q;
  kn_data_fix_t local_q;

  assign fix_request.set = rd_i.op.set;
  assign fix_request.way = rd_i.op.way;
  assign fix_push = rd_any_single && ((rd_i.dop == KN_DOP_READ) || (rd_i.dop == KN_DOP_CLEAN)
      || (rd_i.dop == KN_DOP_SCRUB));

  kn_fifo #(
      .WIDTH($bits(kn_data_fix_t)),
      .DEPTH(KN_FIX_FIFO_DEPTH)
  ) u_fix_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fix_push && !fix_full),
      .data_i (fix_request),
      .full_o (fix_full),
      .pop_i  (fix_ready_i && !fix_empty),
      .data_o (fix_o),
      .empty_o(fix_empty),
      .count_o(fix_count_o)
  );

  assign fix_valid_o = !fix_empty;

  // Ingress takes corrections only in pick slots that kn_data does not ask
  // to leave empty, so a request that finds its FIFO full is corrected here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_valid_q <= 1'b0;
    end else if (fix_push && fix_full) begin
      local_valid_q <= 1'b1;
    end else if (local_take_i) begin
      local_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_push && fix_full) begin
      local_q <= fix_request;
    end
  end

  assign local_valid_o = local_valid_q;
  assign local_o = local_q;

endmodule
