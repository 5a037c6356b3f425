// kn_mem_trk under the gate-level reset check: every tracking entry free and
// no AW, read-port grant or error offered while idle
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  localparam int unsigned IdleCycles = 100;
  localparam int unsigned CheckCycles = 50;

  logic [KN_LINE_W-1:0] line;
  logic wb_hit;
  logic wb_fwd;
  logic trk_hit;
  logic [KN_MTRK_W:0] trk_free_count;
  logic check_blocked;
  logic fwd_go;
  logic issue_go;
  logic awvalid;
  logic bready;
  logic trk_freed;
  logic b_err;
  logic [KN_MTRK_DEPTH-1:0] trk_busy;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    line = '0;
  end

  kn_mem_trk u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_t2_i       (line),
      .wb_hit_t2_o     (wb_hit),
      .wb_fwd_t2_o     (wb_fwd),
      .wb_fwd_idx_t2_o (),
      .trk_hit_t2_o    (trk_hit),
      .trk_free_count_o(trk_free_count),
      .alloc_i         (1'b0),
      .alloc_info_i    ('0),
      .alloc_wb_idx_i  ('0),
      .trk_idx_o       (),
      .wb_valid_i      (1'b0),
      .wb_idx_i        ('0),
      .wb_strb_i       ('0),
      .check_line_i    (line),
      .check_own_i     (1'b0),
      .check_own_idx_i ('0),
      .check_blocked_o (check_blocked),
      .fwd_req_i       (1'b0),
      .fwd_busy_i      (1'b0),
      .fwd_go_o        (fwd_go),
      .issue_go_o      (issue_go),
      .issue_wb_idx_o  (),
      .w_valid_i       (1'b0),
      .wready_i        (1'b1),
      .aw_hold_i       (1'b0),
      .awvalid_o       (awvalid),
      .awready_i       (1'b1),
      .awid_o          (),
      .awline_o        (),
      .awpart_o        (),
      .bvalid_i        (1'b0),
      .bready_o        (bready),
      .bid_i           ('0),
      .bresp_i         ('0),
      .b_enable_i      (1'b1),
      .trk_freed_o     (trk_freed),
      .trk_freed_line_o(),
      .b_err_o         (b_err),
      .b_err_resp_o    (),
      .trk_busy_o      (trk_busy)
  );

  assign control_o = 1024'({
    wb_hit,
    wb_fwd,
    trk_hit,
    trk_free_count,
    check_blocked,
    fwd_go,
    issue_go,
    awvalid,
    bready,
    trk_freed,
    b_err,
    trk_busy
  });

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);

    // No entry holds any line
    repeat (CheckCycles) begin
      @(negedge clk_i) line = KN_LINE_W'({$random, $random});
      #0.1;
      if (trk_free_count !== (KN_MTRK_W + 1)'(KN_MTRK_DEPTH) || trk_busy !== '0) begin
        $display("GLS ERROR: %0d tracking entries free, busy %h", trk_free_count, trk_busy);
        errors_o++;
      end
      if ({wb_hit, wb_fwd, trk_hit, check_blocked, fwd_go, issue_go, awvalid} !== '0) begin
        $display("GLS ERROR: idle line %h gives hits %b, blocked %b, grants %b, AW %b", line, {
                 wb_hit, wb_fwd, trk_hit}, check_blocked, {fwd_go, issue_go}, awvalid);
        errors_o++;
      end
      if ({bready, trk_freed, b_err} !== 3'b100) begin
        $display("GLS ERROR: idle B side shows ready %b, freed %b, error %b", bready, trk_freed,
                 b_err);
        errors_o++;
      end
    end
    $display("kn_mem_trk: %0d tracking entries free", trk_free_count);
    done_o = 1'b1;
  end

endmodule
