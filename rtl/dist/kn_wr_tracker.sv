// Write-response tracker of one port.
//
// An entry is taken per burst at AW acceptance and counts the line
// acknowledgements still owed. Bursts of one AWID are linked in AW order, as
// in the ROB, with the predecessor found by comparing the AWID with the live
// tail entries. A burst's B may leave once its last W beat is in, every line
// is acknowledged and it is at the head of its ID. BRESP is the worst line
// response; BUSER is the old value of an atomic, held in a small RAM.
module kn_wr_tracker
  import kn_pkg::*;
#(
    parameter  int unsigned DEPTH  = KN_WTRK_DEPTH,
    parameter  int unsigned ID_W   = KN_ID_W,
    localparam int unsigned IdxW   = $clog2(DEPTH),
    localparam int unsigned LinesW = $clog2(KN_BEATS_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation at AW acceptance
    output logic                  trk_split_avail_o,
    output logic     [  IdxW-1:0] trk_split_idx_o,
    input  logic                  split_trk_alloc_valid_i,
    input  logic     [  ID_W-1:0] split_trk_alloc_id_i,
    input  logic     [LinesW-1:0] split_trk_alloc_lines_i,
    input  kn_resp_e              split_trk_alloc_resp_i,
    input  logic                  split_trk_alloc_atomic_i,

    // Last W beat of a burst taken
    input logic            split_trk_wdone_valid_i,
    input logic [IdxW-1:0] split_trk_wdone_idx_i,

    // Line acknowledgements from the response buffers
    input logic                      buf_trk_valid_i,
    input logic     [      IdxW-1:0] buf_trk_idx_i,
    input kn_resp_e                  buf_trk_resp_i,
    input logic     [KN_BUSER_W-1:0] buf_trk_amo_i,

    // B channel
    output logic                      trk_b_valid_o,
    input  logic                      trk_b_ready_i,
    output logic     [      ID_W-1:0] trk_b_id_o,
    output kn_resp_e                  trk_b_resp_o,
    output logic     [KN_BUSER_W-1:0] trk_b_user_o
);

  logic     [     DEPTH-1:0]             used_q;
  logic     [     DEPTH-1:0]             head_q;
  logic     [     DEPTH-1:0]             wdone_q;
  logic     [     DEPTH-1:0]             atomic_q;
  logic     [     DEPTH-1:0]             is_tail_q;
  logic     [     DEPTH-1:0][LinesW-1:0] pending_q;
  kn_resp_e [     DEPTH-1:0]             resp_q;
  logic     [     DEPTH-1:0][  ID_W-1:0] id_q;
  logic     [     DEPTH-1:0][  IdxW-1:0] next_q;

  logic     [      IdxW-1:0]             free_idx;
  logic     [     DEPTH-1:0]             tail_match;
  logic                                  pred_live;
  logic     [     DEPTH-1:0]             done;
  logic     [     DEPTH-1:0]             eligible;
  logic     [     DEPTH-1:0]             start_gnt;
  logic     [      IdxW-1:0]             start_idx;
  logic                                  issue_en;
  logic                                  start;

  logic                                  b_valid_q;
  logic     [      ID_W-1:0]             b_id_q;
  kn_resp_e                              b_resp_q;
  logic                                  b_atomic_q;
  logic     [KN_BUSER_W-1:0]             amo_rdata;

  // Free entry, lowest first
  always_comb begin
    free_idx = '0;
    for (int idx = DEPTH - 1; idx >= 0; idx--) begin
      if (!used_q[idx]) free_idx = IdxW'(idx);
    end
  end

  assign trk_split_avail_o = !(&used_q);
  assign trk_split_idx_o   = free_idx;

  // Link behind the youngest burst of the same ID unless it leaves now
  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      tail_match[idx] = used_q[idx] && is_tail_q[idx] && !(start && start_gnt[idx])
          && (id_q[idx] == split_trk_alloc_id_i);
    end
  end

  assign pred_live = (tail_match != '0);

  // B selection
  for (genvar idx = 0; idx < DEPTH; idx++) begin : g_done
    assign done[idx] = (pending_q[idx] == '0);
  end

  assign eligible = used_q & head_q & wdone_q & done;
  assign issue_en = !b_valid_q || trk_b_ready_i;
  assign start = issue_en && (eligible != '0);

  kn_rr_arb #(
      .N(DEPTH)
  ) u_start_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (eligible),
      .gnt_o   (start_gnt),
      .accept_i(start)
  );

  always_comb begin
    start_idx = '0;
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      if (start_gnt[idx]) start_idx |= IdxW'(idx);
    end
  end

  // Entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      head_q <= '0;
      wdone_q <= '0;
      is_tail_q <= '0;
      pending_q <= '0;
    end else begin
      if (start) begin
        used_q[start_idx] <= 1'b0;
        if (!is_tail_q[start_idx]) begin
          head_q[next_q[start_idx]] <= 1'b1;
        end
      end
      if (split_trk_wdone_valid_i) begin
        wdone_q[split_trk_wdone_idx_i] <= 1'b1;
      end
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        if (buf_trk_valid_i && (buf_trk_idx_i == IdxW'(idx))) begin
          pending_q[idx] <= pending_q[idx] - 1'b1;
        end
      end
      if (split_trk_alloc_valid_i) begin
        used_q[free_idx] <= 1'b1;
        head_q[free_idx] <= !pred_live;
        wdone_q[free_idx] <= 1'b0;
        is_tail_q[free_idx] <= 1'b1;
        pending_q[free_idx] <= split_trk_alloc_lines_i;
      end
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        if (split_trk_alloc_valid_i && tail_match[idx]) begin
          is_tail_q[idx] <= 1'b0;
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    if (split_trk_alloc_valid_i) begin
      id_q[free_idx] <= split_trk_alloc_id_i;
      atomic_q[free_idx] <= split_trk_alloc_atomic_i;
    end
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      if (split_trk_alloc_valid_i && tail_match[idx]) begin
        next_q[idx] <= free_idx;
      end
    end
    if (split_trk_alloc_valid_i) begin
      resp_q[free_idx] <= split_trk_alloc_resp_i;
    end
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      if (buf_trk_valid_i && (buf_trk_idx_i == IdxW'(idx)) && (buf_trk_resp_i > resp_q[idx])) begin
        resp_q[idx] <= buf_trk_resp_i;
      end
    end
  end

  // Atomic results; the read register is the BUSER register
  kn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(KN_BUSER_W)
  ) u_amo_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (buf_trk_valid_i),
      .waddr_i   (buf_trk_idx_i),
      .wdata_i   (buf_trk_amo_i),
      .re_i      (start),
      .raddr_i   (start_idx),
      .rdata_o   (amo_rdata)
  );

  // B output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= KN_RESP_OKAY;
      b_atomic_q <= 1'b0;
    end else if (issue_en) begin
      b_valid_q <= start;
      if (start) begin
        b_id_q <= id_q[start_idx];
        b_resp_q <= resp_q[start_idx];
        b_atomic_q <= atomic_q[start_idx];
      end
    end
  end

  assign trk_b_valid_o = b_valid_q;
  assign trk_b_id_o = b_id_q;
  assign trk_b_resp_o = b_resp_q;
  assign trk_b_user_o = b_atomic_q ? amo_rdata : '0;

endmodule
