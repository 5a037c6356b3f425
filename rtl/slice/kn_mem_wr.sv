// Write side of kn_mem: write-back data buffer, write-tracking table, AW, W
// and B channels, and the read-after-evict copies out of the data buffer
//
// Every memory write owns a data entry (the line and strobes, in a RAM) and a
// tracking entry (line address from allocation until B, AWID = its index).
// The writes of one line form a chain in allocation order: each entry waits
// for the B of the one before it, so at most one write per line is out on
// the port. The data RAM has one read port, shared by W and by forward copies.
// A W beat is shown straight from the RAM read register. When a forward copy
// needs the port while that beat waits for WREADY, the beat moves to a spill
// register first.
module kn_mem_wr
  import kn_pkg::*;
#(
    parameter int unsigned WB_DEPTH  = KN_WB_DEPTH,
    parameter int unsigned TRK_DEPTH = KN_MTRK_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T2
    input  logic [KN_LINE_W-1:0] line_t2_i,
    output logic                 wb_hit_t2_o,
    output logic                 wb_fwd_t2_o,
    output logic [  KN_WB_W-1:0] wb_fwd_idx_t2_o,
    output logic                 trk_hit_t2_o,
    output logic [    KN_WB_W:0] wb_free_count_o,
    output logic [  KN_MTRK_W:0] trk_free_count_o,

    // Allocation and forward pin in T4
    input  logic                             alloc_i,
    // The indices in the record repeat wb_idx_o and trk_idx_o
    /* verilator lint_off UNUSEDSIGNAL */
    input  kn_mem_wr_alloc_t                 alloc_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [  KN_WB_W-1:0] wb_idx_o,
    output logic             [KN_MTRK_W-1:0] trk_idx_o,
    input  logic                             pin_i,
    input  logic             [  KN_WB_W-1:0] pin_idx_i,

    // Line data into a write-back entry
    input logic        wb_valid_i,
    input kn_wb_data_t wb_i,

    // Read check: a tracked write to the line other than the reader's own
    input  logic [KN_LINE_W-1:0] check_line_i,
    input  logic                 check_own_i,
    input  logic [KN_MTRK_W-1:0] check_own_idx_i,
    output logic                 check_blocked_o,

    // Forward copies
    input  logic                     fwd_req_i,
    input  logic     [  KN_WB_W-1:0] fwd_wb_idx_i,
    input  logic     [KN_MSHR_W-1:0] fwd_mshr_idx_i,
    output logic                     fwd_accept_o,
    output logic                     fwd_valid_o,
    output kn_fill_t                 fwd_fill_o,
    input  logic                     fwd_take_i,

    // Memory write channels; aw_hold_i keeps a new AW back
    input  logic                   aw_hold_i,
    output logic                   awvalid_o,
    input  logic                   awready_i,
    output logic [KN_MEM_ID_W-1:0] awid_o,
    output logic [  KN_LINE_W-1:0] awline_o,
    output logic [  KN_PART_W-1:0] awpart_o,
    output logic                   wvalid_o,
    input  logic                   wready_i,
    output logic [  KN_DATA_W-1:0] wdata_o,
    output logic [  KN_STRB_W-1:0] wstrb_o,
    input  logic                   bvalid_i,
    output logic                   bready_o,
    input  logic [KN_MEM_ID_W-1:0] bid_i,
    input  logic [            1:0] bresp_i,
    input  logic                   b_enable_i,

    // Events
    output logic                     wb_freed_o,
    output logic                     trk_freed_o,
    output logic [    KN_LINE_W-1:0] trk_freed_line_o,
    output logic                     b_err_o,
    output logic [    KN_LINE_W-1:0] b_err_line_o,
    output logic [KN_MTRK_DEPTH-1:0] trk_busy_o
);

  localparam int unsigned WbW = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int unsigned TrkW = (TRK_DEPTH > 1) ? $clog2(TRK_DEPTH) : 1;
  localparam int unsigned CoolW = 2;
  localparam logic [CoolW-1:0] CoolCycles = CoolW'(3);

  typedef logic [WbW-1:0] wb_idx_t;
  typedef logic [TrkW-1:0] trk_idx_t;

  typedef struct packed {
    logic [KN_DATA_W-1:0] data;
    logic [KN_STRB_W-1:0] strb;
  } wb_row_t;

  typedef struct packed {
    trk_idx_t             trk;
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
  } aw_entry_t;

  typedef struct packed {
    trk_idx_t trk;
    wb_idx_t  wb;
  } w_entry_t;

  // Tracking table
  logic [TRK_DEPTH-1:0] trk_valid_q;
  logic [TRK_DEPTH-1:0] trk_youngest_q;
  logic [TRK_DEPTH-1:0] trk_waits_q;
  logic [TRK_DEPTH-1:0] trk_issued_q;
  logic [TRK_DEPTH-1:0] trk_wsent_q;
  logic [TRK_DEPTH-1:0] trk_data_in_q;
  logic [TRK_DEPTH-1:0] trk_full_q;
  logic [KN_LINE_W-1:0] trk_line_q[TRK_DEPTH];
  logic [KN_PART_W-1:0] trk_part_q[TRK_DEPTH];
  wb_idx_t trk_wb_q[TRK_DEPTH];
  trk_idx_t trk_pred_q[TRK_DEPTH];

  // Data entries
  logic [WB_DEPTH-1:0] wb_valid_q;
  logic [WB_DEPTH-1:0] wb_pinned_q;
  logic [WB_DEPTH-1:0] wb_wsent_q;
  logic [CoolW-1:0] wb_cool_q[WB_DEPTH];
  trk_idx_t wb_trk_q[WB_DEPTH];
  logic [WB_DEPTH-1:0] wb_free;
  logic [WB_DEPTH-1:0] wb_free_prev_q;

  // Channel events
  logic b_fire;
  logic w_fire;
  trk_idx_t b_idx;
  logic w_valid_q;
  logic w_spilled_q;
  w_entry_t w_head;
  wb_row_t w_spill_q;
  logic w_spill;

  assign b_idx = bid_i[TrkW-1:0];
  assign bready_o = b_enable_i;
  assign b_fire = bvalid_i && bready_o;

  // Free lists
  trk_idx_t trk_alloc_idx;
  wb_idx_t  wb_alloc_idx;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      wb_free[e] = !wb_valid_q[e] && !wb_pinned_q[e] && (wb_cool_q[e] == '0);
    end
  end

  always_comb begin
    trk_alloc_idx = '0;
    for (int t = TRK_DEPTH - 1; t >= 0; t--) begin
      if (!trk_valid_q[t]) begin
        trk_alloc_idx = trk_idx_t'(t);
      end
    end
    wb_alloc_idx = '0;
    for (int e = WB_DEPTH - 1; e >= 0; e--) begin
      if (wb_free[e]) begin
        wb_alloc_idx = wb_idx_t'(e);
      end
    end
  end

  assign wb_idx_o = KN_WB_W'(wb_alloc_idx);
  assign trk_idx_o = KN_MTRK_W'(trk_alloc_idx);
  assign wb_free_count_o = (KN_WB_W + 1)'($countones(wb_free));
  assign trk_free_count_o = (KN_MTRK_W + 1)'($countones(~trk_valid_q));
  assign trk_busy_o = KN_MTRK_DEPTH'(trk_valid_q);

  // T2 lookup
  logic [TRK_DEPTH-1:0] t2_match;
  logic [TRK_DEPTH-1:0] t2_fwd;

  always_comb begin
    wb_fwd_idx_t2_o = '0;
    for (int t = 0; t < TRK_DEPTH; t++) begin
      t2_match[t] = trk_valid_q[t] && (trk_line_q[t] == line_t2_i);
      t2_fwd[t] = t2_match[t] && trk_youngest_q[t] && trk_data_in_q[t] && trk_full_q[t] &&
          !trk_wsent_q[t];
      if (t2_fwd[t]) begin
        wb_fwd_idx_t2_o |= KN_WB_W'(trk_wb_q[t]);
      end
    end
  end

  assign trk_hit_t2_o = |t2_match;
  assign wb_hit_t2_o  = |(t2_match & ~trk_wsent_q);
  assign wb_fwd_t2_o  = |t2_fwd;

  // Read check
  logic [TRK_DEPTH-1:0] check_match;

  always_comb begin
    for (int t = 0; t < TRK_DEPTH; t++) begin
      check_match[t] = trk_valid_q[t] && (trk_line_q[t] == check_line_i) &&
          !(check_own_i && check_own_idx_i == KN_MTRK_W'(t));
    end
  end

  assign check_blocked_o = |check_match;

  // Youngest older write of the allocated line; one retiring at B this
  // cycle no longer counts
  logic [TRK_DEPTH-1:0] alloc_pred;
  trk_idx_t alloc_pred_idx;

  always_comb begin
    alloc_pred_idx = '0;
    for (int t = 0; t < TRK_DEPTH; t++) begin
      alloc_pred[t] = trk_valid_q[t] && trk_youngest_q[t] &&
          (trk_line_q[t] == alloc_info_i.line) && !(b_fire && b_idx == trk_idx_t'(t));
      if (alloc_pred[t]) begin
        alloc_pred_idx |= trk_idx_t'(t);
      end
    end
  end

  // Write issue
  logic [TRK_DEPTH-1:0] issue_ready;
  logic [TRK_DEPTH-1:0] issue_grant;
  trk_idx_t issue_idx;
  logic issue_possible;
  logic issue_go;
  logic aw_full;
  logic aw_empty;
  aw_entry_t aw_head;
  logic w_slot_free;

  always_comb begin
    for (int t = 0; t < TRK_DEPTH; t++) begin
      issue_ready[t] = trk_valid_q[t] && !trk_issued_q[t] && trk_data_in_q[t] && !trk_waits_q[t];
    end
  end

  always_comb begin
    issue_idx = '0;
    for (int t = 0; t < TRK_DEPTH; t++) begin
      if (issue_grant[t]) begin
        issue_idx |= trk_idx_t'(t);
      end
    end
  end

  // One W beat is held at a time
  assign w_slot_free = !w_valid_q || wready_i;
  assign issue_possible = (issue_ready != '0) && !aw_full && w_slot_free;

  // Data RAM read port, alternating between W and forward copies
  logic fwd_inflight_q;
  logic [KN_MSHR_W-1:0] fwd_inflight_mshr_q;
  wb_idx_t fwd_inflight_wb_q;
  logic fwd_valid_q;
  logic fwd_want;
  logic fwd_go;
  logic last_fwd_q;
  wb_idx_t fwd_wb;
  wb_row_t ram_rdata;
  logic ram_re;
  wb_idx_t ram_raddr;

  assign fwd_wb = fwd_wb_idx_i[WbW-1:0];
  assign fwd_want = fwd_req_i && !fwd_inflight_q && !fwd_valid_q;
  assign fwd_go = fwd_want && (!issue_possible || !last_fwd_q);
  assign issue_go = issue_possible && !fwd_go;
  assign fwd_accept_o = fwd_go;
  assign ram_re = fwd_go || issue_go;
  assign ram_raddr = fwd_go ? fwd_wb : trk_wb_q[issue_idx];
  assign w_spill = fwd_go && w_valid_q && !w_spilled_q && !wready_i;

  kn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (issue_ready),
      .gnt_o   (issue_grant),
      .accept_i(issue_go)
  );

  kn_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH($bits(wb_row_t))
  ) u_data_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (wb_valid_i),
      .waddr_i   (wb_i.wb_idx[WbW-1:0]),
      .wdata_i   ({wb_i.data, wb_i.strb}),
      .re_i      (ram_re),
      .raddr_i   (ram_raddr),
      .rdata_o   (ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_fwd_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_spilled_q <= 1'b0;
      w_head <= '0;
      fwd_inflight_q <= 1'b0;
      fwd_inflight_mshr_q <= '0;
      fwd_inflight_wb_q <= '0;
      fwd_valid_q <= 1'b0;
    end else begin
      if (ram_re) begin
        last_fwd_q <= fwd_go;
      end
      if (issue_go) begin
        w_valid_q   <= 1'b1;
        w_spilled_q <= 1'b0;
        w_head.trk  <= issue_idx;
        w_head.wb   <= trk_wb_q[issue_idx];
      end else if (w_fire) begin
        w_valid_q   <= 1'b0;
        w_spilled_q <= 1'b0;
      end else if (w_spill) begin
        w_spilled_q <= 1'b1;
      end
      fwd_inflight_q <= fwd_go;
      if (fwd_go) begin
        fwd_inflight_mshr_q <= fwd_mshr_idx_i;
        fwd_inflight_wb_q   <= fwd_wb;
      end
      if (fwd_inflight_q) begin
        fwd_valid_q <= 1'b1;
      end else if (fwd_take_i) begin
        fwd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_spill) begin
      w_spill_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_inflight_q) begin
      fwd_fill_o.mshr <= fwd_inflight_mshr_q;
      fwd_fill_o.resp <= KN_RESP_OKAY;
      fwd_fill_o.data <= ram_rdata.data;
    end
  end

  assign fwd_valid_o = fwd_valid_q;

  // AW queue
  kn_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue_go),
      .data_i ({issue_idx, trk_line_q[issue_idx], trk_part_q[issue_idx]}),
      .full_o (aw_full),
      .pop_i  (awvalid_o && awready_i),
      .data_o (aw_head),
      .empty_o(aw_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  logic aw_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shown_q <= 1'b0;
    end else begin
      aw_shown_q <= awvalid_o && !awready_i;
    end
  end

  assign awvalid_o = !aw_empty && (!aw_hold_i || aw_shown_q);
  assign awid_o = KN_MEM_ID_W'(aw_head.trk);
  assign awline_o = aw_head.line;
  assign awpart_o = aw_head.part;

  // W beat from the RAM read register
  assign wvalid_o = w_valid_q;
  assign wdata_o = w_spilled_q ? w_spill_q.data : ram_rdata.data;
  assign wstrb_o = w_spilled_q ? w_spill_q.strb : ram_rdata.strb;
  assign w_fire = wvalid_o && wready_i;

  // Tracking table update
  trk_idx_t alloc_trk;
  wb_idx_t  alloc_wb;
  trk_idx_t data_trk;

  assign alloc_trk = trk_alloc_idx;
  assign alloc_wb  = wb_alloc_idx;
  assign data_trk  = wb_trk_q[wb_i.wb_idx[WbW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q    <= '0;
      trk_youngest_q <= '0;
      trk_waits_q    <= '0;
      trk_issued_q   <= '0;
      trk_wsent_q    <= '0;
      trk_data_in_q  <= '0;
      trk_full_q     <= '0;
    end else begin
      for (int t = 0; t < TRK_DEPTH; t++) begin
        if (b_fire && b_idx == trk_idx_t'(t)) begin
          trk_valid_q[t] <= 1'b0;
        end
        if (b_fire && trk_waits_q[t] && trk_pred_q[t] == b_idx) begin
          trk_waits_q[t] <= 1'b0;
        end
        if (alloc_i && alloc_pred[t]) begin
          trk_youngest_q[t] <= 1'b0;
        end
        if (issue_go && issue_idx == trk_idx_t'(t)) begin
          trk_issued_q[t] <= 1'b1;
        end
        if (w_fire && w_head.trk == trk_idx_t'(t)) begin
          trk_wsent_q[t] <= 1'b1;
        end
        if (wb_valid_i && data_trk == trk_idx_t'(t)) begin
          trk_data_in_q[t] <= 1'b1;
          trk_full_q[t] <= &wb_i.strb;
        end
        if (alloc_i && alloc_trk == trk_idx_t'(t)) begin
          trk_valid_q[t]    <= 1'b1;
          trk_youngest_q[t] <= 1'b1;
          trk_waits_q[t]    <= |alloc_pred;
          trk_issued_q[t]   <= 1'b0;
          trk_wsent_q[t]    <= 1'b0;
          trk_data_in_q[t]  <= 1'b0;
          trk_full_q[t]     <= 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < TRK_DEPTH; t++) begin : g_trk_record
    always_ff @(posedge clk_i) begin
      if (alloc_i && alloc_trk == trk_idx_t'(t)) begin
        trk_line_q[t] <= alloc_info_i.line;
        trk_part_q[t] <= alloc_info_i.part;
        trk_wb_q[t]   <= alloc_wb;
        trk_pred_q[t] <= alloc_pred_idx;
      end
    end
  end

  // Data entry update. An entry is freed once its W is accepted and no copy
  // is pinned on it, and it is not handed out again for three cycles, so a
  // forward match made in T2 can still pin it in T4.
  logic [WB_DEPTH-1:0] unpin;
  logic [WB_DEPTH-1:0] wb_wsent_next;
  logic [WB_DEPTH-1:0] wb_pinned_next;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      unpin[e] = fwd_inflight_q && fwd_inflight_wb_q == wb_idx_t'(e);
      wb_wsent_next[e] = wb_wsent_q[e] || (w_fire && w_head.wb == wb_idx_t'(e));
      wb_pinned_next[e] = (wb_pinned_q[e] && !unpin[e]) ||
          (pin_i && pin_idx_i[WbW-1:0] == wb_idx_t'(e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q     <= '0;
      wb_pinned_q    <= '0;
      wb_wsent_q     <= '0;
      wb_free_prev_q <= '1;
      for (int e = 0; e < WB_DEPTH; e++) begin
        wb_cool_q[e] <= '0;
      end
    end else begin
      wb_free_prev_q <= wb_free;
      wb_pinned_q <= wb_pinned_next;
      for (int e = 0; e < WB_DEPTH; e++) begin
        wb_wsent_q[e] <= wb_wsent_next[e];
        if (wb_cool_q[e] != '0) begin
          wb_cool_q[e] <= wb_cool_q[e] - 1'b1;
        end
        if (wb_valid_q[e] && wb_wsent_next[e] && !wb_pinned_next[e]) begin
          wb_valid_q[e] <= 1'b0;
          wb_cool_q[e]  <= CoolCycles;
        end else if (!wb_valid_q[e] && unpin[e] && !wb_pinned_next[e]) begin
          wb_cool_q[e] <= CoolCycles;
        end
        if (alloc_i && alloc_wb == wb_idx_t'(e)) begin
          wb_valid_q[e] <= 1'b1;
          wb_wsent_q[e] <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < WB_DEPTH; e++) begin : g_wb_record
    always_ff @(posedge clk_i) begin
      if (alloc_i && alloc_wb == wb_idx_t'(e)) begin
        wb_trk_q[e] <= alloc_trk;
      end
    end
  end

  // Events
  logic trk_freed_q;
  logic [KN_LINE_W-1:0] trk_freed_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_freed_q <= 1'b0;
    end else begin
      trk_freed_q <= b_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      trk_freed_line_q <= trk_line_q[b_idx];
    end
  end

  assign trk_freed_o = trk_freed_q;
  assign trk_freed_line_o = trk_freed_line_q;
  assign wb_freed_o = |(wb_free & ~wb_free_prev_q);
  assign b_err_o = b_fire && (bresp_i != KN_RESP_OKAY);
  assign b_err_line_o = trk_line_q[b_idx];

endmodule
