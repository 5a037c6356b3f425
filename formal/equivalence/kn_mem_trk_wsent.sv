// kn_mem_trk against a copy with another reset value of trk_wsent_q

// One side of the miter
`define KN_MEM_TRK_SIDE(module_name, instance_name, outputs)  \
  module_name #(                                              \
      .WB_DEPTH (WB_DEPTH),                                   \
      .TRK_DEPTH(TRK_DEPTH)                                   \
  ) instance_name (                                           \
      .clk_i           (clk_i),                               \
      .rst_ni          (rst_ni),                              \
      .line_t2_i       (line_t2_i),                           \
      .wb_hit_t2_o     (outputs.wb_hit),                      \
      .wb_fwd_t2_o     (outputs.wb_fwd),                      \
      .wb_fwd_idx_t2_o (outputs.wb_fwd_idx),                  \
      .trk_hit_t2_o    (outputs.trk_hit),                     \
      .trk_free_count_o(outputs.trk_free_count),              \
      .alloc_i         (alloc_i),                             \
      .alloc_info_i    (alloc_info_i),                        \
      .alloc_wb_idx_i  (alloc_wb_idx_i),                      \
      .trk_idx_o       (outputs.trk_idx),                     \
      .wb_valid_i      (wb_valid_i),                          \
      .wb_idx_i        (wb_idx_i),                            \
      .wb_strb_i       (wb_strb_i),                           \
      .check_line_i    (check_line_i),                        \
      .check_own_i     (check_own_i),                         \
      .check_own_idx_i (check_own_idx_i),                     \
      .check_blocked_o (outputs.check_blocked),               \
      .fwd_req_i       (fwd_req_i),                           \
      .fwd_busy_i      (fwd_busy_i),                          \
      .fwd_go_o        (outputs.fwd_go),                      \
      .issue_go_o      (outputs.issue_go),                    \
      .issue_wb_idx_o  (outputs.issue_wb_idx),                \
      .w_valid_i       (w_valid_i),                           \
      .wready_i        (wready_i),                            \
      .aw_hold_i       (aw_hold_i),                           \
      .awvalid_o       (outputs.awvalid),                     \
      .awready_i       (awready_i),                           \
      .awid_o          (outputs.awid),                        \
      .awline_o        (outputs.awline),                      \
      .awpart_o        (outputs.awpart),                      \
      .bvalid_i        (bvalid_i),                            \
      .bready_o        (outputs.bready),                      \
      .bid_i           (bid_i),                               \
      .bresp_i         (bresp_i),                             \
      .b_enable_i      (b_enable_i),                          \
      .trk_freed_o     (outputs.trk_freed),                   \
      .trk_freed_line_o(outputs.trk_freed_line),              \
      .b_err_o         (outputs.b_err),                       \
      .b_err_resp_o    (outputs.b_err_resp),                  \
      .trk_busy_o      (outputs.trk_busy)                     \
  );

module kn_mem_trk_wsent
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
    input logic             [    KN_WB_W-1:0] alloc_wb_idx_i,
    input logic                               wb_valid_i,
    input logic             [    KN_WB_W-1:0] wb_idx_i,
    input logic             [  KN_STRB_W-1:0] wb_strb_i,
    input logic             [  KN_LINE_W-1:0] check_line_i,
    input logic                               check_own_i,
    input logic             [  KN_MTRK_W-1:0] check_own_idx_i,
    input logic                               fwd_req_i,
    input logic                               fwd_busy_i,
    input logic                               w_valid_i,
    input logic                               wready_i,
    input logic                               aw_hold_i,
    input logic                               awready_i,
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
    logic [KN_MTRK_W:0]       trk_free_count;
    logic [KN_MTRK_W-1:0]     trk_idx;
    logic                     check_blocked;
    logic                     fwd_go;
    logic                     issue_go;
    logic [KN_WB_W-1:0]       issue_wb_idx;
    logic                     awvalid;
    logic [KN_MEM_ID_W-1:0]   awid;
    logic [KN_LINE_W-1:0]     awline;
    logic [KN_PART_W-1:0]     awpart;
    logic                     bready;
    logic                     trk_freed;
    logic [KN_LINE_W-1:0]     trk_freed_line;
    logic                     b_err;
    logic [1:0]               b_err_resp;
    logic [KN_MTRK_DEPTH-1:0] trk_busy;
  } side_t;

  side_t gold_out;
  side_t gate_out;

  `KN_MEM_TRK_SIDE(kn_mem_trk, gold, gold_out)
  `KN_MEM_TRK_SIDE(kn_mem_trk_gate, gate, gate_out)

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
      assume (gold.u_aw_ram.array_q == gate.u_aw_ram.array_q);
      assume (gold.u_aw_ram.rdata_q == gate.u_aw_ram.rdata_q);
      assume (gold.u_b_ram.array_q == gate.u_b_ram.array_q);
      assume (gold.u_b_ram.rdata_q == gate.u_b_ram.rdata_q);
      assume (gold.aw_trk_q == gate.aw_trk_q);
      assume (gold.aw_addr_q == gate.aw_addr_q);
      assume (gold.trk_line_q == gate.trk_line_q);
      assume (gold.trk_wb_q == gate.trk_wb_q);
      assume (gold.trk_pred_q == gate.trk_pred_q);
      assume (gold.wb_trk_q == gate.wb_trk_q);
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
      assert (gold.u_aw_ram.array_q == gate.u_aw_ram.array_q);
      assert (gold.u_aw_ram.rdata_q == gate.u_aw_ram.rdata_q);
      assert (gold.u_b_ram.array_q == gate.u_b_ram.array_q);
      assert (gold.u_b_ram.rdata_q == gate.u_b_ram.rdata_q);
      assert (gold.aw_count_q == gate.aw_count_q);
      assert (gold.aw_read_q == gate.aw_read_q);
      assert (gold.aw_write_q == gate.aw_write_q);
      assert (gold.aw_trk_q == gate.aw_trk_q);
      assert (gold.aw_addr_q == gate.aw_addr_q);
      assert (gold.aw_late_q == gate.aw_late_q);
      assert (gold.aw_late_slot_q == gate.aw_late_slot_q);
      assert (gold.aw_shown_q == gate.aw_shown_q);
      assert (gold.u_issue_arb.priority_mask_q == gate.u_issue_arb.priority_mask_q);
      assert (gold.trk_valid_q == gate.trk_valid_q);
      assert (gold.trk_youngest_q == gate.trk_youngest_q);
      assert (gold.trk_waits_q == gate.trk_waits_q);
      assert (gold.trk_issued_q == gate.trk_issued_q);
      assert ((gold.trk_wsent_q & gold.trk_valid_q) == (gate.trk_wsent_q & gate.trk_valid_q));
      assert (gold.trk_data_in_q == gate.trk_data_in_q);
      assert (gold.trk_full_q == gate.trk_full_q);
      assert (gold.trk_line_q == gate.trk_line_q);
      assert (gold.trk_wb_q == gate.trk_wb_q);
      assert (gold.trk_pred_q == gate.trk_pred_q);
      assert (gold.wb_trk_q == gate.wb_trk_q);
      assert (gold.last_fwd_q == gate.last_fwd_q);
      assert (gold.w_trk_q == gate.w_trk_q);
      assert (gold.trk_freed_q == gate.trk_freed_q);
      assert (gold.b_err_q == gate.b_err_q);
      assert (gold.b_err_resp_q == gate.b_err_resp_q);
    end
  end

endmodule

`undef KN_MEM_TRK_SIDE
