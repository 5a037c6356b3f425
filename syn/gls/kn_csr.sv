// kn_csr under the gate-level reset check: slices idle, then a CONFIG read
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  localparam int unsigned NumSlices = 2;
  localparam int unsigned InitCycles = 256 + 16;
  localparam logic [15:0] ConfigAddr = 16'h0008;
  localparam logic [31:0] ConfigLayout = 32'h0802_0102;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [NumSlices-1:0] slice_init_done = '0;
  logic part_wr;
  kn_pkg::kn_slice_cfg_t slice_cfg;
  logic maint_start;
  logic [NumSlices-1:0] inject;
  logic [NumSlices-1:0] stat_req;
  logic [NumSlices-1:0] err_ready;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
  end

  kn_csr u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .apb_psel_i               (apb_psel),
      .apb_penable_i            (apb_penable),
      .apb_paddr_i              (apb_paddr),
      .apb_pwrite_i             (1'b0),
      .apb_pwdata_i             ('0),
      .apb_pstrb_i              ('0),
      .apb_pprot_i              ('0),
      .apb_prdata_o             (apb_prdata),
      .apb_pready_o             (apb_pready),
      .apb_pslverr_o            (apb_pslverr),
      .irq_o                    (irq),
      .slice_csr_init_done_i    (slice_init_done),
      .csr_slice_part_wr_o      (part_wr),
      .csr_slice_part_wr_reg_o  (),
      .csr_slice_part_wr_idx_o  (),
      .csr_slice_part_wr_cfg_o  (),
      .csr_slice_cfg_o          (slice_cfg),
      .csr_slice_maint_start_o  (maint_start),
      .csr_slice_maint_cmd_o    (),
      .slice_csr_maint_done_i   ('0),
      .slice_csr_way_power_i    ('1),
      .csr_slice_inject_o       (inject),
      .csr_slice_inject_cfg_o   (),
      .slice_csr_inject_done_i  ('0),
      .csr_slice_stat_req_o     (stat_req),
      .csr_slice_stat_req_info_o(),
      .slice_csr_stat_valid_i   ('0),
      .slice_csr_stat_data_i    ('0),
      .slice_csr_err_valid_i    ('0),
      .slice_csr_err_i          ('0),
      .csr_slice_err_ready_o    (err_ready)
  );

  assign control_o = 1024'({
    apb_pready, apb_pslverr, irq, part_wr, slice_cfg, maint_start, inject, stat_req, err_ready
  });

  initial begin
    @(posedge rst_ni);

    // Slice initialization
    repeat (InitCycles) @(posedge clk_i);
    @(negedge clk_i) slice_init_done = '1;

    // CONFIG read, sampled half a cycle before the completing edge
    @(negedge clk_i);
    apb_psel  = 1'b1;
    apb_paddr = ConfigAddr;
    @(negedge clk_i) apb_penable = 1'b1;
    #0.2;
    for (int wait_cycles = 0; apb_pready !== 1'b1; wait_cycles++) begin
      if (wait_cycles == 64) begin
        $display("GLS ERROR: no PREADY");
        errors_o++;
        break;
      end
      @(negedge clk_i);
      #0.2;
    end
    if (apb_prdata !== ConfigLayout || apb_pslverr !== 1'b0) begin
      $display("GLS ERROR: CONFIG read 0x%08h slverr %b, expected 0x%08h", apb_prdata, apb_pslverr,
               ConfigLayout);
      errors_o++;
    end
    @(negedge clk_i);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    done_o = 1'b1;
  end

endmodule
