// kn_ingress under the gate-level reset check: idle, then scrub operations picked
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned IdleCycles = 100;
  localparam int unsigned MaintOps = 8;
  localparam int unsigned MaintCycles = 200;

  logic init_done;
  logic maint_valid;
  kn_pipe_op_t maint_op;
  kn_slice_cfg_t cfg;
  int maint_taken = 0;
  int ops_issued = 0;

  logic [NumPorts-1:0] rd_credit;
  logic [NumPorts-1:0] wr_credit;
  logic [NumPorts-1:0] wdata_credit;
  logic replay_pop;
  logic tagpipe_valid;
  logic inval_ready;
  logic maint_ready;
  logic fix_ready;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    init_done = 1'b0;
    maint_valid = 1'b0;
  end

  // Configuration as the register block leaves reset: scrub off, four slots
  // of every window for internal operations, every way powered
  assign cfg = {1'b0, 16'd1024, 5'd4, {KN_WAYS{1'b1}}};

  always_comb begin
    maint_op = '0;
    maint_op.op = KN_OP_SCRUB;
    maint_op.by_way = 1'b1;
    maint_op.line = KN_LINE_W'(maint_taken);
  end

  // The netlist is synthesized with the layout build's sizes
  kn_ingress u_dut (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .dist_ingress_rd_valid_i       ('0),
      .dist_ingress_rd_hdr_i         ('0),
      .dist_ingress_wr_valid_i       ('0),
      .dist_ingress_wr_hdr_i         ('0),
      .dist_ingress_wr_data_i        ('0),
      .ingress_dist_rd_credit_o      (rd_credit),
      .ingress_dist_wr_credit_o      (wr_credit),
      .ingress_dist_wdata_credit_o   (wdata_credit),
      .tagpipe_ingress_init_done_i   (init_done),
      .tagpipe_ingress_admit_i       (1'b1),
      .tagpipe_ingress_replay_valid_i(1'b0),
      .tagpipe_ingress_replay_op_i   ('0),
      .ingress_tagpipe_replay_pop_o  (replay_pop),
      .ingress_tagpipe_valid_o       (tagpipe_valid),
      .ingress_tagpipe_op_o          (),
      .tagpipe_ingress_wdb_free_i    (1'b0),
      .tagpipe_ingress_wdb_free_idx_i('0),
      .tagpipe_ingress_miss_alloc_i  (1'b0),
      .tagpipe_ingress_miss_part_i   ('0),
      .mshr_ingress_inval_valid_i    (1'b0),
      .mshr_ingress_inval_op_i       ('0),
      .ingress_mshr_inval_ready_o    (inval_ready),
      .maint_ingress_valid_i         (maint_valid),
      .maint_ingress_op_i            (maint_op),
      .ingress_maint_ready_o         (maint_ready),
      .data_ingress_fix_valid_i      (1'b0),
      .data_ingress_fix_set_i        ('0),
      .data_ingress_fix_way_i        ('0),
      .ingress_data_fix_ready_o      (fix_ready),
      .data_ingress_bubble_req_i     (1'b0),
      .data_ingress_wdb_rd_i         (1'b0),
      .data_ingress_wdb_rd_idx_i     ('0),
      .ingress_data_wdb_rd_data_o    (),
      .data_ingress_wdb_free_i       (1'b0),
      .data_ingress_wdb_free_idx_i   ('0),
      .csr_part_wr_i                 (1'b0),
      .csr_part_wr_reg_i             (1'b0),
      .csr_part_wr_idx_i             ('0),
      .csr_part_wr_cfg_i             ('0),
      .csr_slice_cfg_i               (cfg)
  );

  assign control_o = 1024'({
    rd_credit,
    wr_credit,
    wdata_credit,
    replay_pop,
    tagpipe_valid,
    inval_ready,
    maint_ready,
    fix_ready
  });

  // Nothing may leave ingress before the tag initialization is done
  always @(posedge clk_i) begin
    if (rst_ni && !init_done && tagpipe_valid === 1'b1) begin
      $display("GLS ERROR: operation issued before the tag initialization");
      errors_o++;
    end
  end

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (tagpipe_valid !== 1'b0 || rd_credit !== '0 || wr_credit !== '0) begin
      $display("GLS ERROR: valid %b, credits %b %b while idle", tagpipe_valid, rd_credit,
               wr_credit);
      errors_o++;
    end

    // Scrub operations are offered one at a time and must each be picked
    @(negedge clk_i) init_done = 1'b1;
    maint_valid = 1'b1;
    repeat (MaintCycles) begin
      @(posedge clk_i);
      ops_issued += int'(tagpipe_valid === 1'b1);
      if (maint_ready === 1'b1) begin
        maint_taken++;
        if (maint_taken == MaintOps) break;
      end
    end
    @(negedge clk_i) maint_valid = 1'b0;
    if (maint_taken != MaintOps || ops_issued < MaintOps - 1) begin
      $display("GLS ERROR: %0d of %0d scrub operations taken, %0d issued", maint_taken, MaintOps,
               ops_issued);
      errors_o++;
    end
    $display("kn_ingress: %0d scrub operations taken", maint_taken);
    done_o = 1'b1;
  end

endmodule
