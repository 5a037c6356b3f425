// Write tracking of kn_mem: one entry per memory write from allocation to B
//
// The entry index is the AWID. The writes of one line form a chain in
// allocation order, and each waits for the B of the one before it, so at most
// one write per line is out on the port. The issue pick also arbitrates the
// read port of the data RAM in kn_mem_wb between W beats and forward copies,
// so the choice settles in this block and the data buffer only registers it.
// Lines and partitions that are read by index (AW and B) come from two RAM
// copies of the table; the searched lines stay in flops.
module kn_mem_trk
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
    output logic [  KN_MTRK_W:0] trk_free_count_o,

    // Allocation in T4, with the data entry that kn_mem_wb hands out
    input  logic                             alloc_i,
    // The indices in the record repeat alloc_wb_idx_i and trk_idx_o
    /* verilator lint_off UNUSEDSIGNAL */
    input  kn_mem_wr_alloc_t                 alloc_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [  KN_WB_W-1:0] alloc_wb_idx_i,
    output logic             [KN_MTRK_W-1:0] trk_idx_o,

    // Line data arriving in a data entry
    input logic                 wb_valid_i,
    input logic [  KN_WB_W-1:0] wb_idx_i,
    input logic [KN_STRB_W-1:0] wb_strb_i,

    // Read check: a tracked write to the line other than the reader's own
    input  logic [KN_LINE_W-1:0] check_line_i,
    input  logic                 check_own_i,
    input  logic [KN_MTRK_W-1:0] check_own_idx_i,
    output logic                 check_blocked_o,

    // Read port of the data RAM
    input  logic               fwd_req_i,
    input  logic               fwd_busy_i,
    output logic               fwd_go_o,
    output logic               issue_go_o,
    output logic [KN_WB_W-1:0] issue_wb_idx_o,
    input  logic               w_valid_i,
    input  logic               wready_i,

    // Memory write address and response; aw_hold_i keeps a new AW back
    input  logic                   aw_hold_i,
    output logic                   awvalid_o,
    input  logic                   awready_i,
    output logic [KN_MEM_ID_W-1:0] awid_o,
    output logic [  KN_LINE_W-1:0] awline_o,
    output logic [  KN_PART_W-1:0] awpart_o,
    input  logic                   bvalid_i,
    output logic                   bready_o,
    input  logic [KN_MEM_ID_W-1:0] bid_i,
    input  logic [            1:0] bresp_i,
    input  logic                   b_enable_i,

    // Events. The write error flag and its response follow the B by a cycle,
    // together with the freed line.
    output logic                     trk_freed_o,
    output logic [    KN_LINE_W-1:0] trk_freed_line_o,
    output logic                     b_err_o,
    output logic [              1:0] b_err_resp_o,
    output logic [KN_MTRK_DEPTH-1:0] trk_busy_o
);

  localparam int unsigned WbW = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int unsigned TrkW = (TRK_DEPTH > 1) ? $clog2(TRK_DEPTH) : 1;
  localparam int unsigned AwDepth = 2;
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);

  typedef logic [WbW-1:0] wb_idx_t;
  typedef logic [TrkW-1:0] trk_idx_t;

  typedef struct packed {
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
  } aw_addr_t;

  // Tracking table
  logic [TRK_DEPTH-1:0] trk_valid_q;
  logic [TRK_DEPTH-1:0] trk_youngest_q;
  logic [TRK_DEPTH-1:0] trk_waits_q;
  logic [TRK_DEPTH-1:0] trk_issued_q;
  logic [TRK_DEPTH-1:0] trk_wsent_q;
  logic [TRK_DEPTH-1:0] trk_data_in_q;
  logic [TRK_DEPTH-1:0] trk_full_q;
  logic [KN_LINE_W-1:0] trk_line_q[TRK_DEPTH];
  wb_idx_t trk_wb_q[TRK_DEPTH];
  trk_idx_t trk_pred_q[TRK_DEPTH];
  trk_idx_t wb_trk_q[WB_DEPTH];

  // Channel events
  logic b_fire;
  logic w_fire;
  trk_idx_t b_idx;
  trk_idx_t w_trk_q;

  assign b_idx = bid_i[TrkW-1:0];
  assign bready_o = b_enable_i;
  assign b_fire = bvalid_i && bready_o;
  assign w_fire = w_valid_i && wready_i;

  // Free list
  trk_idx_t trk_alloc_idx;

  always_comb begin
    trk_alloc_idx = '0;
    for (int t = TRK_DEPTH - 1; t >= 0; t--) begin
      if (!trk_valid_q[t]) begin
        trk_alloc_idx = trk_idx_t'(t);
      end
    end
  end

  assign trk_idx_o = KN_MTRK_W'(trk_alloc_idx);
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
  assign w_slot_free = !w_valid_i || wready_i;
  assign issue_possible = (issue_ready != '0) && !aw_full && w_slot_free;

  // Data RAM read port, alternating between W and forward copies
  logic last_fwd_q;
  logic fwd_want;
  logic fwd_go;

  assign fwd_want = fwd_req_i && !fwd_busy_i;
  assign fwd_go = fwd_want && (!issue_possible || !last_fwd_q);
  assign issue_go = issue_possible && !fwd_go;
  assign fwd_go_o = fwd_go;
  assign issue_go_o = issue_go;
  assign issue_wb_idx_o = KN_WB_W'(trk_wb_q[issue_idx]);

  kn_rr_arb #(
      .N(TRK_DEPTH)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (issue_ready),
      .gnt_o   (issue_grant),
      .accept_i(issue_go)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_fwd_q <= 1'b0;
      w_trk_q <= '0;
    end else begin
      if (fwd_go || issue_go) begin
        last_fwd_q <= fwd_go;
      end
      if (issue_go) begin
        w_trk_q <= issue_idx;
      end
    end
  end

  // Line and partition copies, read by the issue and by B
  aw_addr_t aw_ram_rdata;
  logic [KN_LINE_W-1:0] b_ram_rdata;

  kn_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(aw_addr_t))
  ) u_aw_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (alloc_i),
      .waddr_i   (trk_alloc_idx),
      .wdata_i   ({alloc_info_i.line, alloc_info_i.part}),
      .re_i      (issue_go),
      .raddr_i   (issue_idx),
      .rdata_o   (aw_ram_rdata)
  );

  kn_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH(KN_LINE_W)
  ) u_b_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (alloc_i),
      .waddr_i   (trk_alloc_idx),
      .wdata_i   (alloc_info_i.line),
      .re_i      (b_fire),
      .raddr_i   (b_idx),
      .rdata_o   (b_ram_rdata)
  );

  // AW queue. A slot takes its line and partition from the RAM copy in the
  // cycle after the issue, and until then the head shows the RAM output, so
  // AW leaves as early as it would from a queue written at the issue.
  logic [AwCountW-1:0] aw_count_q;
  logic aw_read_q;
  logic aw_write_q;
  trk_idx_t aw_trk_q[AwDepth];
  aw_addr_t aw_addr_q[AwDepth];
  logic aw_late_q;
  logic aw_late_slot_q;
  logic aw_pop;
  logic aw_empty;
  logic aw_shown_q;
  aw_addr_t aw_head;

  assign aw_full = (aw_count_q == AwCountW'(AwDepth));
  assign aw_empty = (aw_count_q == '0);
  assign aw_pop = awvalid_o && awready_i;
  assign aw_head = (aw_late_q && aw_late_slot_q == aw_read_q) ? aw_ram_rdata : aw_addr_q[aw_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      aw_read_q <= 1'b0;
      aw_write_q <= 1'b0;
      aw_late_q <= 1'b0;
      aw_late_slot_q <= 1'b0;
      aw_shown_q <= 1'b0;
    end else begin
      if (issue_go && !aw_pop) begin
        aw_count_q <= aw_count_q + 1'b1;
      end else if (aw_pop && !issue_go) begin
        aw_count_q <= aw_count_q - 1'b1;
      end
      if (issue_go) begin
        aw_write_q <= !aw_write_q;
      end
      if (aw_pop) begin
        aw_read_q <= !aw_read_q;
      end
      aw_late_q <= issue_go;
      if (issue_go) begin
        aw_late_slot_q <= aw_write_q;
      end
      aw_shown_q <= awvalid_o && !awready_i;
    end
  end

  for (genvar k = 0; k < AwDepth; k++) begin : g_aw_slot
    always_ff @(posedge clk_i) begin
      if (issue_go && aw_write_q == 1'(k)) begin
        aw_trk_q[k] <= issue_idx;
      end
      if (aw_late_q && aw_late_slot_q == 1'(k)) begin
        aw_addr_q[k] <= aw_ram_rdata;
      end
    end
  end

  assign awvalid_o = !aw_empty && (!aw_hold_i || aw_shown_q);
  assign awid_o = KN_MEM_ID_W'(aw_trk_q[aw_read_q]);
  assign awline_o = aw_head.line;
  assign awpart_o = aw_head.part;

  // Tracking table update
  trk_idx_t alloc_trk;
  trk_idx_t data_trk;

  assign alloc_trk = trk_alloc_idx;
  assign data_trk  = wb_trk_q[wb_idx_i[WbW-1:0]];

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
        if (w_fire && w_trk_q == trk_idx_t'(t)) begin
          trk_wsent_q[t] <= 1'b1;
        end
        if (wb_valid_i && data_trk == trk_idx_t'(t)) begin
          trk_data_in_q[t] <= 1'b1;
          trk_full_q[t] <= &wb_strb_i;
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
        trk_wb_q[t]   <= alloc_wb_idx_i[WbW-1:0];
        trk_pred_q[t] <= alloc_pred_idx;
      end
    end
  end

  for (genvar e = 0; e < WB_DEPTH; e++) begin : g_wb_owner
    always_ff @(posedge clk_i) begin
      if (alloc_i && alloc_wb_idx_i[WbW-1:0] == wb_idx_t'(e)) begin
        wb_trk_q[e] <= alloc_trk;
      end
    end
  end

  // Events
  logic trk_freed_q;
  logic b_err_q;
  logic [1:0] b_err_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_freed_q  <= 1'b0;
      b_err_q      <= 1'b0;
      b_err_resp_q <= '0;
    end else begin
      trk_freed_q <= b_fire;
      b_err_q <= b_fire && (bresp_i != KN_RESP_OKAY);
      if (b_fire) begin
        b_err_resp_q <= bresp_i;
      end
    end
  end

  assign trk_freed_o = trk_freed_q;
  assign trk_freed_line_o = b_ram_rdata;
  assign b_err_o = b_err_q;
  assign b_err_resp_o = b_err_resp_q;

endmodule
