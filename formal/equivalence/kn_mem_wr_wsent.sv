// kn_mem_wr against a copy with another reset value of trk_wsent_q

// One side of the miter
`define KN_MEM_WR_SIDE(module_name, instance_name, outputs)  \
  module_name #(                                             \
      .WB_DEPTH (WB_DEPTH),                                  \
      .TRK_DEPTH(TRK_DEPTH)                                  \
  ) instance_name (                                          \
      .clk_i           (clk_i),                              \
      .rst_ni          (rst_ni),                             \
      .line_t2_i       (line_t2_i),                          \
      .wb_hit_t2_o     (outputs.wb_hit),                     \
      .wb_fwd_t2_o     (outputs.wb_fwd),                     \
      .wb_fwd_idx_t2_o (outputs.wb_fwd_idx),                 \
      .trk_hit_t2_o    (outputs.trk_hit),                    \
      .wb_free_count_o (outputs.wb_free_count),              \
      .trk_free_count_o(outputs.trk_free_count),             \
      .alloc_i         (alloc_i),                            \
      .alloc_info_i    (alloc_info_i),                       \
      .wb_idx_o        (outputs.wb_idx),                     \
      .trk_idx_o       (outputs.trk_idx),                    \
      .pin_i           (pin_i),                              \
      .pin_idx_i       (pin_idx_i),                          \
      .wb_valid_i      (wb_valid_i),                         \
      .wb_i            (wb_i),                               \
      .check_line_i    (check_line_i),                       \
      .check_own_i     (check_own_i),                        \
      .check_own_idx_i (check_own_idx_i),                    \
      .check_blocked_o (outputs.check_blocked),              \
      .fwd_req_i       (fwd_req_i),                          \
      .fwd_wb_idx_i    (fwd_wb_idx_i),                       \
      .fwd_mshr_idx_i  (fwd_mshr_idx_i),                     \
      .fwd_accept_o    (outputs.fwd_accept),                 \
      .fwd_valid_o     (outputs.fwd_valid),                  \
      .fwd_fill_o      (outputs.fwd_fill),                   \
      .fwd_take_i      (fwd_take_i),                         \
      .aw_hold_i       (aw_hold_i),                          \
      .awvalid_o       (outputs.awvalid),                    \
      .awready_i       (awready_i),                          \
      .awid_o          (outputs.awid),                       \
      .awline_o        (outputs.awline),                     \
      .awpart_o        (outputs.awpart),                     \
      .wvalid_o        (outputs.wvalid),                     \
      .wready_i        (wready_i),                           \
      .wdata_o         (outputs.wdata),                      \
      .wstrb_o         (outputs.wstrb),                      \
      .bvalid_i        (bvalid_i),                           \
      .bready_o        (outputs.bready),                     \
      .bid_i           (bid_i),                              \
      .bresp_i         (bresp_i),                            \
      .b_enable_i      (b_enable_i),                         \
      .wb_freed_o      (outputs.wb_freed),                   \
      .trk_freed_o     (outputs.trk_freed),                  \
      .trk_freed_line_o(outputs.trk_freed_line),             \
      .b_err_o         (outputs.b_err),                      \
      .b_err_line_o    (outputs.b_err_line),                 \
      .trk_busy_o      (outputs.trk_busy)                    \
  );

module kn_mem_wr_wsent
  import kn_pkg::*;
#(
    parameter int unsigned WB_DEPTH  = KN_WB_DEPTH,
    parameter int unsigned TRK_DEPTH = KN_MTRK_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             [  KN_LINE_W-1:0] line_t2_i,
    input logic                               alloc_i,
    input kn_mem_wr_alloc_t                   alloc_info_i,
    input logic                               pin_i,
    input logic             [    KN_WB_W-1:0] pin_idx_i,
    input logic                               wb_valid_i,
    input kn_wb_data_t                        wb_i,
    input logic             [  KN_LINE_W-1:0] check_line_i,
    input logic                               check_own_i,
    input logic             [  KN_MTRK_W-1:0] check_own_idx_i,
    input logic                               fwd_req_i,
    input logic             [    KN_WB_W-1:0] fwd_wb_idx_i,
    input logic             [  KN_MSHR_W-1:0] fwd_mshr_idx_i,
    input logic                               fwd_take_i,
    input logic                               aw_hold_i,
    input logic                               awready_i,
    input logic                               wready_i,
    input logic                               bvalid_i,
    input logic             [KN_MEM_ID_W-1:0] bid_i,
    input logic             [            1:0] bresp_i,
    input logic                               b_enable_i
);

  // Outputs of one side
  typedef struct packed {
    logic                     wb_hit;
    logic                     wb_fwd;
    logic [KN_WB_W-1:0]       wb_fwd_idx;
    logic                     trk_hit;
    logic [KN_WB_W:0]         wb_free_count;
    logic [KN_MTRK_W:0]       trk_free_count;
    logic [KN_WB_W-1:0]       wb_idx;
    logic [KN_MTRK_W-1:0]     trk_idx;
    logic                     check_blocked;
    logic                     fwd_accept;
    logic                     fwd_valid;
    kn_fill_t                 fwd_fill;
    logic                     awvalid;
    logic [KN_MEM_ID_W-1:0]   awid;
    logic [KN_LINE_W-1:0]     awline;
    logic [KN_PART_W-1:0]     awpart;
    logic                     wvalid;
    logic [KN_DATA_W-1:0]     wdata;
    logic [KN_STRB_W-1:0]     wstrb;
    logic                     bready;
    logic                     wb_freed;
    logic                     trk_freed;
    logic [KN_LINE_W-1:0]     trk_freed_line;
    logic                     b_err;
    logic [KN_LINE_W-1:0]     b_err_line;
    logic [KN_MTRK_DEPTH-1:0] trk_busy;
  } side_t;

  side_t gold_out;
  side_t gate_out;

  `KN_MEM_WR_SIDE(kn_mem_wr, gold, gold_out)
  `KN_MEM_WR_SIDE(kn_mem_wr_gate, gate, gate_out)

  // First cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Both sides leave power-up with the same contents in every flop without
  // a reset, and the first cycle is a reset. Later resets are free.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (gold.u_data_ram.array_q == gate.u_data_ram.array_q);
      assume (gold.u_data_ram.rdata_q == gate.u_data_ram.rdata_q);
      assume (gold.u_aw_fifo.storage_q == gate.u_aw_fifo.storage_q);
      assume (gold.w_spill_q == gate.w_spill_q);
      assume (gold.trk_line_q == gate.trk_line_q);
      assume (gold.trk_part_q == gate.trk_part_q);
      assume (gold.trk_wb_q == gate.trk_wb_q);
      assume (gold.trk_pred_q == gate.trk_pred_q);
      assume (gold.wb_trk_q == gate.wb_trk_q);
      assume (gold.trk_freed_line_q == gate.trk_freed_line_q);
      assume (gold_out.fwd_fill == gate_out.fwd_fill);
    end
  end

  // Same outputs
  always_comb begin
    if (!first_q) begin
      assert (gold_out == gate_out);
    end
  end

  // Inductive invariant: every flop matches its copy, and the sent flag of
  // a tracking entry matches while the entry is valid
  always_comb begin
    if (!first_q) begin
      assert (gold.u_data_ram.array_q == gate.u_data_ram.array_q);
      assert (gold.u_data_ram.rdata_q == gate.u_data_ram.rdata_q);
      assert (gold.u_aw_fifo.storage_q == gate.u_aw_fifo.storage_q);
      assert (gold.u_aw_fifo.write_index_q == gate.u_aw_fifo.write_index_q);
      assert (gold.u_aw_fifo.read_index_q == gate.u_aw_fifo.read_index_q);
      assert (gold.u_aw_fifo.count_q == gate.u_aw_fifo.count_q);
      assert (gold.w_spill_q == gate.w_spill_q);
      assert (gold.u_issue_arb.priority_mask_q == gate.u_issue_arb.priority_mask_q);
      assert (gold.trk_valid_q == gate.trk_valid_q);
      assert (gold.trk_youngest_q == gate.trk_youngest_q);
      assert (gold.trk_waits_q == gate.trk_waits_q);
      assert (gold.trk_issued_q == gate.trk_issued_q);
      assert ((gold.trk_wsent_q & gold.trk_valid_q) == (gate.trk_wsent_q & gate.trk_valid_q));
      assert (gold.trk_data_in_q == gate.trk_data_in_q);
      assert (gold.trk_full_q == gate.trk_full_q);
      assert (gold.trk_line_q == gate.trk_line_q);
      assert (gold.trk_part_q == gate.trk_part_q);
      assert (gold.trk_wb_q == gate.trk_wb_q);
      assert (gold.trk_pred_q == gate.trk_pred_q);
      assert (gold.wb_valid_q == gate.wb_valid_q);
      assert (gold.wb_pinned_q == gate.wb_pinned_q);
      assert (gold.wb_wsent_q == gate.wb_wsent_q);
      assert (gold.wb_cool_q == gate.wb_cool_q);
      assert (gold.wb_trk_q == gate.wb_trk_q);
      assert (gold.wb_free_prev_q == gate.wb_free_prev_q);
      assert (gold.last_fwd_q == gate.last_fwd_q);
      assert (gold.w_valid_q == gate.w_valid_q);
      assert (gold.w_spilled_q == gate.w_spilled_q);
      assert (gold.w_head == gate.w_head);
      assert (gold.fwd_inflight_q == gate.fwd_inflight_q);
      assert (gold.fwd_inflight_mshr_q == gate.fwd_inflight_mshr_q);
      assert (gold.fwd_inflight_wb_q == gate.fwd_inflight_wb_q);
      assert (gold.fwd_valid_q == gate.fwd_valid_q);
      assert (gold.aw_shown_q == gate.aw_shown_q);
      assert (gold.trk_freed_q == gate.trk_freed_q);
      assert (gold.trk_freed_line_q == gate.trk_freed_line_q);
    end
  end

endmodule

`undef KN_MEM_WR_SIDE
