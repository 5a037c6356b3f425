// kn_mshr_list under the gate-level reset check: no element offered after
// reset, then one allocation and the walk of its list of one, which must
// offer the allocating requester as the last element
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
  localparam int unsigned CountW = KN_SEC_W + 1;
  localparam logic [KN_LINE_W-1:0] Line = KN_LINE_W'(42'h3_0000_1234);
  localparam logic [KN_ID_W-1:0] Id = KN_ID_W'(8'h5a);

  logic alloc;
  kn_mshr_alloc_t alloc_info;
  kn_sec_t sec;
  logic merge_start;
  logic [KN_MSHRS-1:0][CountW-1:0] count;
  logic sec_valid;
  kn_sec_t sec_out;
  logic sec_last;
  logic done_no_alloc;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    alloc = 1'b0;
    alloc_info = '0;
    alloc_info.line = Line;
    sec = '0;
    sec.op = KN_OP_READ;
    sec.axi_id = Id;
    merge_start = 1'b0;
  end

  kn_mshr_list u_dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .hit_t2_i                    (1'b0),
      .hit_idx_t2_i                ('0),
      .merging_t2_i                (1'b0),
      .sec_full_t2_i               (1'b0),
      .tagpipe_mshr_alloc_t4_i     (alloc),
      .tagpipe_mshr_alloc_info_t4_i(alloc_info),
      .alloc_idx_i                 ('0),
      .tagpipe_mshr_append_t4_i    (1'b0),
      .tagpipe_mshr_append_idx_t4_i('0),
      .tagpipe_mshr_sec_t4_i       (sec),
      .count_o                     (count),
      .data_mshr_merge_start_i     (merge_start),
      .data_mshr_merge_idx_i       ('0),
      .mshr_data_info_o            (),
      .mshr_data_sec_valid_o       (sec_valid),
      .mshr_data_sec_o             (sec_out),
      .mshr_data_sec_last_o        (sec_last),
      .data_mshr_sec_pop_i         (1'b0),
      .data_mshr_merge_done_i      (1'b0),
      .done_idx_o                  (),
      .done_no_alloc_o             (done_no_alloc)
  );

  assign control_o = 1024'({count, sec_valid});

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if ({count, sec_valid} !== '0) begin
      $display("GLS ERROR: after reset counts %h, element offered %b", count, sec_valid);
      errors_o++;
    end

    // One miss allocates entry 0, and its fill merge starts
    @(negedge clk_i) alloc = 1'b1;
    @(negedge clk_i) alloc = 1'b0;
    repeat (WaitCycles) @(posedge clk_i);
    @(negedge clk_i) merge_start = 1'b1;
    @(negedge clk_i) merge_start = 1'b0;
    #0.1;
    if (count[0] !== CountW'(1) || sec_valid !== 1'b1 || sec_last !== 1'b1 ||
        sec_out.axi_id !== Id) begin
      $display("GLS ERROR: walk of a list of one: count %0d, valid %b, last %b, id %h", count[0],
               sec_valid, sec_last, sec_out.axi_id);
      errors_o++;
    end
    $display("kn_mshr_list: list of one offered");
    done_o = 1'b1;
  end

endmodule
