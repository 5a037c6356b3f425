// kn_tp_array under the gate-level reset check: the tag initialization, then
// reads of freshly initialized sets, whose entries and copies must be empty
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  // Layout build: 256 sets, initialized one per cycle
  localparam int unsigned SetW = 8;
  localparam int unsigned InitW = 8;
  localparam int unsigned InitLimit = 400;
  localparam int unsigned ReadCycles = 32;
  localparam int unsigned ReadLatency = 2;

  logic init;
  logic [InitW-1:0] init_count;
  logic pick;
  logic [SetW-1:0] pick_set;
  // Copies of valid, stash and partition (kn_tp_copy_t)
  logic [KN_WAYS-1:0][KN_PART_W+1:0] copy;
  logic [KN_WAYS-1:0] ce;
  logic [KN_WAYS-1:0] ue;
  logic [KN_WAYS-1:0] hit;
  logic [KN_WAYS-1:0] way_init_done;
  logic [KN_WAYS-1:0] way_off;
  logic inject_done;
  int init_cycles = 0;
  int reads = 0;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    pick = 1'b0;
    pick_set = '0;
  end

  kn_tp_array u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_o         (init),
      .init_count_o   (init_count),
      .pick_i         (pick),
      .pick_set_i     (pick_set),
      .set_t1_i       ('0),
      .t3_valid_i     (1'b0),
      .set_t3_i       ('0),
      .t4_valid_i     (1'b0),
      .set_t4_i       ('0),
      .t5_valid_i     (1'b0),
      .set_t5_i       ('0),
      .line_t2_i      ('0),
      .dec_t4_i       ('0),
      .entry_t4_i     ('0),
      .dec_t5_i       ('0),
      .entry_t5_i     ('0),
      .dec_t6_i       ('0),
      .entry_t6_i     ('0),
      .entry_t2_o     (),
      .copy_t2_o      (copy),
      .ce_t2_o        (ce),
      .ue_t2_o        (ue),
      .hit_t2_o       (hit),
      .rrip_t2_o      (),
      .pwr_down_i     ('0),
      .way_init_i     ('0),
      .way_init_done_o(way_init_done),
      .way_off_o      (way_off),
      .inject_i       (1'b0),
      .inject_cfg_i   ('0),
      .inject_done_o  (inject_done)
  );

  assign control_o = 1024'({init, init_count, way_init_done, way_off, inject_done});

  // The T2 lookups of a read set must be known and empty after the
  // initialization
  always @(posedge clk_i) begin
    if (reads > ReadLatency) begin
      if ({ce, ue, hit, copy} !== '0) begin
        $display("GLS ERROR: set read after init gives ce %h, ue %h, hit %h, copies %h", ce, ue, hit,
                 copy);
        errors_o++;
      end
    end
  end

  initial begin
    @(posedge rst_ni);
    while (init !== 1'b0 && init_cycles < InitLimit) begin
      @(posedge clk_i);
      init_cycles++;
    end
    if (init !== 1'b0) begin
      $display("GLS ERROR: tag initialization not done after %0d cycles", InitLimit);
      errors_o++;
    end

    // One set per cycle, as ingress picks them
    repeat (ReadCycles) begin
      @(negedge clk_i);
      pick = 1'b1;
      pick_set = SetW'(reads * 37);
      reads++;
    end
    @(negedge clk_i) pick = 1'b0;
    repeat (ReadLatency + 1) @(posedge clk_i);
    $display("kn_tp_array: initialized in %0d cycles, %0d sets read", init_cycles, reads);
    done_o = 1'b1;
  end

endmodule
