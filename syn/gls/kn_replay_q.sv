// kn_replay_q under the gate-level reset check: an empty queue, looked up by
// line every cycle, with every resource it waits for free
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  localparam int unsigned CountW = $clog2(KN_REPLAY_DEPTH + 1);
  localparam int unsigned RsvNum = 3;
  localparam int unsigned RspCntW = $clog2(KN_RSP_FIFO_DEPTH) + 1;
  localparam int unsigned IdleCycles = 100;
  localparam int unsigned LookupCycles = 50;

  logic by_line;
  logic [KN_LINE_W-1:0] lookup_line;
  logic out_valid;
  logic lookup_match;
  logic [CountW-1:0] free_count;
  logic [RsvNum-1:0] rsv_valid;
  logic [31:0] backstop_count;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    by_line = 1'b0;
    lookup_line = '0;
  end

  kn_replay_q u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (1'b0),
      .push_entry_i        ('0),
      .out_valid_o         (out_valid),
      .out_op_o            (),
      .out_cause_o         (),
      .pop_i               (1'b0),
      .lookup_by_line_t2_i (by_line),
      .lookup_line_t2_i    (lookup_line),
      .lookup_age_t2_i     ('0),
      .lookup_match_t2_o   (lookup_match),
      .free_count_o        (free_count),
      .rsv_valid_o         (rsv_valid),
      .rsv_slot_o          (),
      .pick_slot_o         (),
      .flight_slot_o       (),
      .older_o             (),
      .mshr_free_count_i   ((KN_MSHR_W + 1)'(KN_MSHRS)),
      .mem_wb_free_count_i ((KN_WB_W + 1)'(KN_WB_DEPTH)),
      .mem_trk_free_count_i((KN_MTRK_W + 1)'(KN_MTRK_DEPTH)),
      .data_rsp_free_i     (RspCntW'(KN_RSP_FIFO_DEPTH)),
      .data_ack_free_i     (RspCntW'(KN_RSP_FIFO_DEPTH)),
      .data_merge_wait_i   (1'b0),
      .mshr_retire_i       (1'b0),
      .mshr_retire_line_i  ('0),
      .mem_fill_i          (1'b0),
      .mem_fill_err_i      (1'b0),
      .data_merge_done_i   (1'b0),
      .data_merge_err_i    (1'b0),
      .mem_wb_freed_i      (1'b0),
      .mem_trk_freed_i     (1'b0),
      .mem_trk_freed_line_i('0),
      .data_rmw_done_i     (1'b0),
      .data_rmw_done_set_i ('0),
      .data_rsp_freed_i    (1'b0),
      .backstop_count_o    (backstop_count)
  );

  assign control_o = 1024'({out_valid, lookup_match, free_count, rsv_valid, backstop_count});

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (out_valid !== 1'b0 || free_count !== CountW'(KN_REPLAY_DEPTH) || rsv_valid !== '0) begin
      $display("GLS ERROR: empty queue shows valid %b, %0d free, reservations %b", out_valid,
               free_count, rsv_valid);
      errors_o++;
    end

    // An empty queue matches no line
    repeat (LookupCycles) begin
      @(negedge clk_i);
      by_line = 1'b1;
      lookup_line = KN_LINE_W'({$random, $random});
      @(posedge clk_i);
      if (lookup_match !== 1'b0) begin
        $display("GLS ERROR: empty queue matches line %h", lookup_line);
        errors_o++;
      end
    end
    @(negedge clk_i) by_line = 1'b0;
    if (backstop_count !== '0) begin
      $display("GLS ERROR: %0d backstop wakes with an empty queue", backstop_count);
      errors_o++;
    end
    $display("kn_replay_q: %0d free entries, %0d lookups", free_count, LookupCycles);
    done_o = 1'b1;
  end

endmodule
