// kn_maint under the gate-level reset check: idle, then the scrubber enabled
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  localparam int unsigned IdleCycles = 300;
  localparam int unsigned ScrubCycles = 200;

  kn_pkg::kn_slice_cfg_t cfg;
  logic scrub_en;
  logic [15:0] scrub_interval;
  int scrub_reads = 0;
  logic done;
  logic [kn_pkg::KN_WAYS-1:0] way_power;
  logic ingress_valid;
  logic [kn_pkg::KN_WAYS-1:0] alloc_ways;
  logic [kn_pkg::KN_WAYS-1:0] tag_pwr_down;
  logic [kn_pkg::KN_WAYS-1:0] way_init;
  logic [kn_pkg::KN_WAYS-1:0] data_pwr_down;

  // Configuration as the register block leaves reset: scrub off, interval
  // 1024, four internal slots, every way powered
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    scrub_en = 1'b0;
    scrub_interval = 16'd1024;
  end

  assign cfg = {scrub_en, scrub_interval, 5'd4, 16'hFFFF};

  kn_maint u_dut (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .slice_idx_i                  ('0),
      .csr_maint_start_i            (1'b0),
      .csr_maint_cmd_i              ('0),
      .maint_csr_done_o             (done),
      .csr_slice_cfg_i              (cfg),
      .maint_csr_way_power_o        (way_power),
      .maint_ingress_valid_o        (ingress_valid),
      .maint_ingress_op_o           (),
      .ingress_maint_ready_i        (1'b1),
      .tagpipe_maint_commit_i       (1'b0),
      .tagpipe_maint_replay_i       (1'b0),
      .maint_tagpipe_cmd_o          (),
      .maint_tagpipe_alloc_ways_o   (alloc_ways),
      .maint_tagpipe_pwr_down_o     (tag_pwr_down),
      .maint_tagpipe_way_init_o     (way_init),
      .tagpipe_maint_way_init_done_i('0),
      .maint_data_pwr_down_o        (data_pwr_down),
      .mem_maint_trk_busy_i         ('0)
  );

  assign control_o = 1024'({
    done, way_power, ingress_valid, alloc_ways, tag_pwr_down, way_init, data_pwr_down
  });

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (way_power !== '1 || ingress_valid !== 1'b0) begin
      $display("GLS ERROR: way power %h, ingress valid %b after reset", way_power, ingress_valid);
      errors_o++;
    end

    // The scrubber issues reads at its interval
    @(negedge clk_i) scrub_en = 1'b1;
    scrub_interval = 16'd8;
    repeat (ScrubCycles) begin
      @(posedge clk_i);
      scrub_reads += int'(ingress_valid === 1'b1);
    end
    if (scrub_reads == 0) begin
      $display("GLS ERROR: no scrub read in %0d cycles", ScrubCycles);
      errors_o++;
    end
    $display("kn_maint: %0d scrub reads", scrub_reads);
    done_o = 1'b1;
  end

endmodule
