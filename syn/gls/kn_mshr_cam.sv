// kn_mshr_cam under the gate-level reset check: every entry free after reset,
// then one allocation, which must hit on its line with its way pending and
// move the allocation index on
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
  // The layout build's 256 sets
  localparam int unsigned SetW = 8;
  localparam int unsigned CountW = KN_SEC_W + 1;
  localparam logic [KN_LINE_W-1:0] Line = KN_LINE_W'(42'h3_0000_1234);
  localparam logic [KN_WAY_W-1:0] Way = KN_WAY_W'(3);

  logic [SetW-1:0] set_t1;
  logic [KN_LINE_W-1:0] line_t2;
  logic alloc;
  kn_mshr_alloc_t alloc_info;
  logic [KN_MSHRS-1:0][CountW-1:0] count;
  logic hit;
  logic no_alloc;
  logic wr_reserved;
  logic merging;
  logic sec_full;
  logic [KN_SEC_W:0] sec_count;
  logic [KN_WAYS-1:0] pending_ways;
  logic repair;
  logic [KN_MSHR_W:0] free_count_t2;
  logic [KN_MSHR_W:0] free_count_t3;
  logic [KN_MSHR_W-1:0] alloc_idx;
  logic retire;
  logic [KN_MSHRS-1:0] park_release;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    set_t1 = '0;
    line_t2 = '0;
    alloc = 1'b0;
    alloc_info = '0;
    alloc_info.line = Line;
    alloc_info.way = Way;
    count = '0;
  end

  kn_mshr_cam u_dut (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .tagpipe_mshr_set_t1_i         (set_t1),
      .tagpipe_mshr_line_t2_i        (line_t2),
      .mshr_tagpipe_hit_t2_o         (hit),
      .mshr_tagpipe_idx_t2_o         (),
      .mshr_tagpipe_no_alloc_t2_o    (no_alloc),
      .mshr_tagpipe_wr_reserved_t2_o (wr_reserved),
      .mshr_tagpipe_merging_t2_o     (merging),
      .mshr_tagpipe_sec_full_t2_o    (sec_full),
      .mshr_tagpipe_sec_count_t2_o   (sec_count),
      .mshr_tagpipe_pending_ways_t2_o(pending_ways),
      .tagpipe_mshr_repair_ways_t2_i ('0),
      .mshr_tagpipe_repair_t2_o      (repair),
      .mshr_tagpipe_repair_info_t2_o (),
      .mshr_tagpipe_free_count_t2_o  (free_count_t2),
      .mshr_tagpipe_free_count_t3_o  (free_count_t3),
      .tagpipe_mshr_alloc_t4_i       (alloc),
      .tagpipe_mshr_alloc_info_t4_i  (alloc_info),
      .tagpipe_mshr_append_t4_i      (1'b0),
      .tagpipe_mshr_append_idx_t4_i  ('0),
      .tagpipe_mshr_append_op_t4_i   ('0),
      .mshr_tagpipe_alloc_idx_t4_o   (alloc_idx),
      .tagpipe_mshr_repair_done_t4_i (1'b0),
      .tagpipe_mshr_inval_done_t4_i  (1'b0),
      .tagpipe_mshr_inval_idx_t4_i   ('0),
      .mshr_tagpipe_retire_o         (retire),
      .mshr_tagpipe_retire_idx_o     (),
      .mshr_tagpipe_retire_line_o    (),
      .data_mshr_merge_done_i        (1'b0),
      .data_mshr_merge_err_i         (1'b0),
      .done_idx_i                    ('0),
      .done_no_alloc_i               (1'b0),
      .merging_i                     ('0),
      .retire_wait_i                 ('0),
      .count_i                       (count),
      .mem_mshr_trk_freed_i          (1'b0),
      .mem_mshr_trk_freed_line_i     ('0),
      .park_release_o                (park_release)
  );

  assign control_o = 1024'({
    hit,
    no_alloc,
    wr_reserved,
    merging,
    sec_full,
    sec_count,
    pending_ways,
    repair,
    free_count_t2,
    free_count_t3,
    alloc_idx,
    retire,
    park_release
  });

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (free_count_t2 !== (KN_MSHR_W + 1)'(KN_MSHRS) || free_count_t3 !== free_count_t2 ||
        alloc_idx !== '0 || {hit, pending_ways, repair, retire, park_release} !== '0) begin
      $display("GLS ERROR: after reset %0d and %0d free, index %0d, hit %b, pending %h, retire %b",
               free_count_t2, free_count_t3, alloc_idx, hit, pending_ways, retire);
      errors_o++;
    end

    // One miss allocates in T4, with a list of one
    @(negedge clk_i) alloc = 1'b1;
    @(negedge clk_i) alloc = 1'b0;
    count[0] = CountW'(1);
    repeat (WaitCycles) @(posedge clk_i);

    // Lookup of the line, its set a cycle ahead
    @(negedge clk_i) set_t1 = Line[SetW-1:0];
    @(negedge clk_i) line_t2 = Line;
    set_t1 = '0;
    #0.1;
    if (hit !== 1'b1 || sec_count !== (KN_SEC_W + 1)'(1) || pending_ways !== (KN_WAYS'(1) << Way) ||
        repair !== 1'b0 || alloc_idx !== KN_MSHR_W'(1) ||
        free_count_t2 !== (KN_MSHR_W + 1)'(KN_MSHRS - 1)) begin
      $display("GLS ERROR: after one allocation hit %b, pending %h, index %0d, %0d free", hit,
               pending_ways, alloc_idx, free_count_t2);
      errors_o++;
    end
    @(negedge clk_i) line_t2 = '0;
    $display("kn_mshr_cam: line hit, next index %0d", alloc_idx);
    done_o = 1'b1;
  end

endmodule
