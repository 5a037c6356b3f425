// kn_mshr_issue under the gate-level reset check: no request and no
// invalidation after reset, then one allocation, which must send one memory
// request and leave its entry waiting for the fill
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
  localparam int unsigned WaitCycles = 20;
  localparam logic [KN_LINE_W-1:0] Line = KN_LINE_W'(42'h3_0000_1234);

  logic alloc;
  kn_mshr_alloc_t alloc_info;
  logic [KN_MSHRS-1:0] merging;
  logic [KN_MSHRS-1:0] retire_wait;
  logic inval_valid;
  logic req_valid;
  int requests = 0;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    alloc = 1'b0;
    alloc_info = '0;
    alloc_info.line = Line;
  end

  kn_mshr_issue u_dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .tagpipe_mshr_alloc_t4_i     (alloc),
      .tagpipe_mshr_alloc_info_t4_i(alloc_info),
      .alloc_idx_i                 ('0),
      .tagpipe_mshr_inval_done_t4_i(1'b0),
      .tagpipe_mshr_inval_idx_t4_i ('0),
      .retire_i                    (1'b0),
      .retire_idx_i                ('0),
      .data_mshr_merge_start_i     (1'b0),
      .data_mshr_merge_idx_i       ('0),
      .data_mshr_merge_done_i      (1'b0),
      .data_mshr_merge_err_i       (1'b0),
      .done_idx_i                  ('0),
      .done_no_alloc_i             (1'b0),
      .merging_o                   (merging),
      .retire_wait_o               (retire_wait),
      .mshr_ingress_inval_valid_o  (inval_valid),
      .mshr_ingress_inval_op_o     (),
      .ingress_mshr_inval_ready_i  (1'b1),
      .mshr_mem_req_valid_o        (req_valid),
      .mshr_mem_req_o              (),
      .mem_mshr_req_ready_i        (1'b1),
      .mem_mshr_req_blocked_i      (1'b0),
      .mem_mshr_fill_i             (1'b0),
      .mem_mshr_fill_idx_i         ('0),
      .park_release_i              ('0),
      .mem_mshr_line_idx_i         ('0),
      .mshr_mem_line_o             ()
  );

  assign control_o = 1024'({merging, retire_wait, inval_valid, req_valid});

  always @(posedge clk_i) begin
    if (rst_ni) begin
      requests += int'(req_valid === 1'b1);
    end
  end

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if ({merging, retire_wait, inval_valid, req_valid} !== '0) begin
      $display("GLS ERROR: after reset merging %h, retire %h, invalidation %b, request %b",
               merging, retire_wait, inval_valid, req_valid);
      errors_o++;
    end

    // One miss allocates entry 0 in T4
    @(negedge clk_i) alloc = 1'b1;
    @(negedge clk_i) alloc = 1'b0;
    repeat (WaitCycles) @(posedge clk_i);
    #0.1;
    if (requests != 1 || {merging, retire_wait, inval_valid, req_valid} !== '0) begin
      $display("GLS ERROR: after one allocation %0d requests, merging %h, request %b", requests,
               merging, req_valid);
      errors_o++;
    end
    $display("kn_mshr_issue: %0d memory request", requests);
    done_o = 1'b1;
  end

endmodule
