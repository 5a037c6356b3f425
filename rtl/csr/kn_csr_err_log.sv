// Error event collection: slice arbitration, saturating counters and the
// 8-record error log.
//
// Slices hold their events with valid/ready and we take one per cycle. The
// arbiter serves in batches: the slices requesting when a batch opens are
// taken in slice order before any later request, so every slice is served
// within NUM_SLICES cycles and events of one cycle enter the log in slice
// order. An accepted event is registered once, then counted and pushed, and
// a record that finds the log full is dropped with the overflow flag set.
module kn_csr_err_log
  import kn_pkg::*;
  import kn_csr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES,
    parameter int unsigned NUM_SETS   = KN_NUM_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // Events from the slices
    input  logic    [NUM_SLICES-1:0] slice_csr_err_valid_i,
    input  kn_err_t [NUM_SLICES-1:0] slice_csr_err_i,
    output logic    [NUM_SLICES-1:0] csr_slice_err_ready_o,

    // Software controls
    input logic log_pop_i,
    input logic log_overflow_clear_i,
    input logic count_clear_i,

    // Log and counters as read by software
    output kn_err_rec_t                                            log_head_o,
    output logic                                                   log_valid_o,
    output logic        [KN_ERR_LOG_COUNT_W-1:0]                   log_count_o,
    output logic                                                   log_overflow_o,
    output logic        [      KN_ERR_KINDS-1:0][KN_ERR_CNT_W-1:0] err_count_o,

    // Interrupt events
    output logic event_corr_o,
    output logic event_uncorr_o,
    output logic event_mem_o,
    output logic event_overflow_o
);

  localparam logic [KN_SET_W_MAX-1:0] SetMask = KN_SET_W_MAX'(NUM_SETS - 1);

  logic [NUM_SLICES-1:0] batch_q;
  logic [NUM_SLICES-1:0] batch_pending;
  logic [NUM_SLICES-1:0] candidates;
  logic [NUM_SLICES-1:0] grant;
  logic accept;
  kn_err_rec_t granted_rec;
  kn_err_rec_t rec_q;
  logic rec_valid_q;
  logic log_full;
  logic log_empty;
  logic log_push;
  logic log_drop;
  logic overflow_q;
  logic [KN_ERR_KINDS-1:0] count_inc;
  logic [KN_ERR_KINDS-1:0][KN_ERR_CNT_W-1:0] count_q;

  // Batch arbitration
  assign batch_pending = batch_q & slice_csr_err_valid_i;
  assign candidates = (batch_pending != '0) ? batch_pending : slice_csr_err_valid_i;
  assign grant = candidates & ~(candidates - 1'b1);
  assign accept = (candidates != '0);
  assign csr_slice_err_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_q <= '0;
    end else if (accept) begin
      batch_q <= candidates & ~grant;
    end
  end

  // Record of the granted slice, fields that do not apply forced to zero
  always_comb begin
    kn_err_t event_sel;
    logic [2:0] granule_sel;
    logic scrub_sel;
    kn_resp_e resp_sel;
    logic [KN_SLICE_W-1:0] slice_sel;
    logic is_data;
    logic is_tag;
    logic is_mem;

    event_sel = '0;
    granule_sel = '0;
    scrub_sel = 1'b0;
    resp_sel = KN_RESP_OKAY;
    slice_sel = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (grant[s]) begin
        event_sel = slice_csr_err_i[s];
        granule_sel = slice_csr_err_i[s].granule;
        scrub_sel = slice_csr_err_i[s].scrub;
        resp_sel = slice_csr_err_i[s].resp;
        slice_sel = KN_SLICE_W'(s);
      end
    end

    is_data = (event_sel.kind == KN_ERR_DATA_CE) || (event_sel.kind == KN_ERR_DATA_UE);
    is_tag = (event_sel.kind == KN_ERR_TAG_CE) || (event_sel.kind == KN_ERR_TAG_UE);
    is_mem = (event_sel.kind == KN_ERR_MEM_RD) || (event_sel.kind == KN_ERR_MEM_WR);

    granted_rec.kind = event_sel.kind;
    granted_rec.slice = slice_sel;
    granted_rec.way = is_mem ? '0 : event_sel.way;
    granted_rec.granule = is_data ? granule_sel : '0;
    granted_rec.scrub = scrub_sel;
    granted_rec.resp = is_mem ? resp_sel : KN_RESP_OKAY;
    granted_rec.set = event_sel.set & SetMask;
    granted_rec.line = is_tag ? '0 : event_sel.line;
  end

  // Accepted event register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rec_q <= granted_rec;
    end
  end

  // Log FIFO
  assign log_push = rec_valid_q && !log_full;
  assign log_drop = rec_valid_q && log_full;

  kn_fifo #(
      .WIDTH($bits(kn_err_rec_t)),
      .DEPTH(KN_ERR_LOG_DEPTH)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (log_push),
      .data_i (rec_q),
      .full_o (log_full),
      .pop_i  (log_pop_i && !log_empty),
      .data_o (log_head_o),
      .empty_o(log_empty),
      .count_o(log_count_o)
  );

  assign log_valid_o = !log_empty;

  // Overflow flag, a drop in the clearing cycle wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (log_drop || log_overflow_clear_i) begin
      overflow_q <= log_drop;
    end
  end

  assign log_overflow_o = overflow_q;

  // Saturating counters; an event in the clearing cycle is kept
  always_comb begin
    for (int unsigned k = 0; k < KN_ERR_KINDS; k++) begin
      count_inc[k] = rec_valid_q && (rec_q.kind == kn_err_kind_e'(k));
    end
  end

  for (genvar k = 0; k < KN_ERR_KINDS; k++) begin : g_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= '0;
      end else if (count_clear_i) begin
        count_q[k] <= KN_ERR_CNT_W'(count_inc[k]);
      end else if (count_inc[k] && (count_q[k] != '1)) begin
        count_q[k] <= count_q[k] + 1'b1;
      end
    end
  end

  assign err_count_o = count_q;

  // Interrupt events
  assign event_corr_o = count_inc[KN_ERR_DATA_CE] || count_inc[KN_ERR_TAG_CE];
  assign event_uncorr_o = count_inc[KN_ERR_DATA_UE] || count_inc[KN_ERR_TAG_UE];
  assign event_mem_o = count_inc[KN_ERR_MEM_RD] || count_inc[KN_ERR_MEM_WR];
  assign event_overflow_o = log_drop;

endmodule
