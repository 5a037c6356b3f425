// Knighton-LLC system-level cache. The distribution unit splits and hashes
// requests from the request ports onto the slices over the credited request
// network, every slice owns the lines that hash to it and drives its own
// memory port, and the response network brings data and acknowledgements
// back for reordering at the ports. The register block broadcasts the
// partition table and commands to every slice.
module kn_top
  import kn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = KN_NUM_PORTS,
    parameter int unsigned NUM_CORE_PORTS = KN_NUM_CORE_PORTS,
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES,
    parameter int unsigned NUM_SETS = KN_NUM_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // Request ports
    input  logic [NUM_PORTS-1:0]                 s_axi_awvalid_i,
    output logic [NUM_PORTS-1:0]                 s_axi_awready_o,
    input  logic [NUM_PORTS-1:0][   KN_ID_W-1:0] s_axi_awid_i,
    input  logic [NUM_PORTS-1:0][ KN_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [NUM_PORTS-1:0][           7:0] s_axi_awlen_i,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awsize_i,
    input  logic [NUM_PORTS-1:0][           1:0] s_axi_awburst_i,
    input  logic [NUM_PORTS-1:0]                 s_axi_awlock_i,
    // Cache, protection, QoS and region attributes are accepted and ignored,
    // because a memory-side cache is transparent to them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awcache_i,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awprot_i,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awqos_i,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awregion_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][ KN_USER_W-1:0] s_axi_awuser_i,
    input  logic [NUM_PORTS-1:0]                 s_axi_wvalid_i,
    output logic [NUM_PORTS-1:0]                 s_axi_wready_o,
    input  logic [NUM_PORTS-1:0][ KN_DATA_W-1:0] s_axi_wdata_i,
    input  logic [NUM_PORTS-1:0][ KN_STRB_W-1:0] s_axi_wstrb_i,
    input  logic [NUM_PORTS-1:0]                 s_axi_wlast_i,
    output logic [NUM_PORTS-1:0]                 s_axi_bvalid_o,
    input  logic [NUM_PORTS-1:0]                 s_axi_bready_i,
    output logic [NUM_PORTS-1:0][   KN_ID_W-1:0] s_axi_bid_o,
    output logic [NUM_PORTS-1:0][           1:0] s_axi_bresp_o,
    output logic [NUM_PORTS-1:0][KN_BUSER_W-1:0] s_axi_buser_o,
    input  logic [NUM_PORTS-1:0]                 s_axi_arvalid_i,
    output logic [NUM_PORTS-1:0]                 s_axi_arready_o,
    input  logic [NUM_PORTS-1:0][   KN_ID_W-1:0] s_axi_arid_i,
    input  logic [NUM_PORTS-1:0][ KN_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [NUM_PORTS-1:0][           7:0] s_axi_arlen_i,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_arsize_i,
    input  logic [NUM_PORTS-1:0][           1:0] s_axi_arburst_i,
    input  logic [NUM_PORTS-1:0]                 s_axi_arlock_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arcache_i,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_arprot_i,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arqos_i,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arregion_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][ KN_USER_W-1:0] s_axi_aruser_i,
    output logic [NUM_PORTS-1:0]                 s_axi_rvalid_o,
    input  logic [NUM_PORTS-1:0]                 s_axi_rready_i,
    output logic [NUM_PORTS-1:0][   KN_ID_W-1:0] s_axi_rid_o,
    output logic [NUM_PORTS-1:0][ KN_DATA_W-1:0] s_axi_rdata_o,
    output logic [NUM_PORTS-1:0][           1:0] s_axi_rresp_o,
    output logic [NUM_PORTS-1:0]                 s_axi_rlast_o,

    // Memory ports, one per slice
    output logic [NUM_SLICES-1:0]                  m_axi_awvalid_o,
    input  logic [NUM_SLICES-1:0]                  m_axi_awready_i,
    output logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_axi_awid_o,
    output logic [NUM_SLICES-1:0][  KN_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [NUM_SLICES-1:0][            7:0] m_axi_awlen_o,
    output logic [NUM_SLICES-1:0][            2:0] m_axi_awsize_o,
    output logic [NUM_SLICES-1:0][            1:0] m_axi_awburst_o,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_awcache_o,
    output logic [NUM_SLICES-1:0][            2:0] m_axi_awprot_o,
    output logic [NUM_SLICES-1:0]                  m_axi_wvalid_o,
    input  logic [NUM_SLICES-1:0]                  m_axi_wready_i,
    output logic [NUM_SLICES-1:0][  KN_DATA_W-1:0] m_axi_wdata_o,
    output logic [NUM_SLICES-1:0][  KN_STRB_W-1:0] m_axi_wstrb_o,
    output logic [NUM_SLICES-1:0]                  m_axi_wlast_o,
    input  logic [NUM_SLICES-1:0]                  m_axi_bvalid_i,
    output logic [NUM_SLICES-1:0]                  m_axi_bready_o,
    input  logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_axi_bid_i,
    input  logic [NUM_SLICES-1:0][            1:0] m_axi_bresp_i,
    output logic [NUM_SLICES-1:0]                  m_axi_arvalid_o,
    input  logic [NUM_SLICES-1:0]                  m_axi_arready_i,
    output logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_axi_arid_o,
    output logic [NUM_SLICES-1:0][  KN_ADDR_W-1:0] m_axi_araddr_o,
    output logic [NUM_SLICES-1:0][            7:0] m_axi_arlen_o,
    output logic [NUM_SLICES-1:0][            2:0] m_axi_arsize_o,
    output logic [NUM_SLICES-1:0][            1:0] m_axi_arburst_o,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_arcache_o,
    output logic [NUM_SLICES-1:0][            2:0] m_axi_arprot_o,
    input  logic [NUM_SLICES-1:0]                  m_axi_rvalid_i,
    output logic [NUM_SLICES-1:0]                  m_axi_rready_o,
    input  logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_axi_rid_i,
    input  logic [NUM_SLICES-1:0][  KN_DATA_W-1:0] m_axi_rdata_i,
    input  logic [NUM_SLICES-1:0][            1:0] m_axi_rresp_i,
    input  logic [NUM_SLICES-1:0]                  m_axi_rlast_i,

    // Register block
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic [15:0] apb_paddr_i,
    input  logic        apb_pwrite_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,
    output logic        irq_o
);

  logic                                           rst_sync_n;

  // Request network
  logic          [ NUM_PORTS-1:0][NUM_SLICES-1:0] dist_slice_rd_valid;
  kn_req_hdr_t   [ NUM_PORTS-1:0]                 dist_slice_rd_hdr;
  logic          [ NUM_PORTS-1:0][NUM_SLICES-1:0] dist_slice_wr_valid;
  kn_req_hdr_t   [ NUM_PORTS-1:0]                 dist_slice_wr_hdr;
  kn_wdata_t     [ NUM_PORTS-1:0]                 dist_slice_wr_data;
  logic          [NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_dist_rd_credit;
  logic          [NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_dist_wr_credit;
  logic          [NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_dist_wdata_credit;

  // Response network
  logic          [NUM_SLICES-1:0]                 slice_dist_rdata_valid;
  kn_rsp_data_t  [NUM_SLICES-1:0]                 slice_dist_rdata;
  logic          [NUM_SLICES-1:0]                 slice_dist_ack_valid;
  kn_rsp_ack_t   [NUM_SLICES-1:0]                 slice_dist_ack;
  logic          [NUM_SLICES-1:0][ NUM_PORTS-1:0] dist_slice_rdata_credit;
  logic          [NUM_SLICES-1:0][ NUM_PORTS-1:0] dist_slice_ack_credit;

  // Register block to slices
  logic          [NUM_SLICES-1:0]                 slice_csr_init_done;
  logic                                           csr_slice_part_wr;
  logic                                           csr_slice_part_wr_reg;
  logic          [ KN_PART_W-1:0]                 csr_slice_part_wr_idx;
  kn_part_cfg_t                                   csr_slice_part_wr_cfg;
  kn_slice_cfg_t                                  csr_slice_cfg;
  logic                                           csr_slice_maint_start;
  kn_maint_cmd_t                                  csr_slice_maint_cmd;
  logic          [NUM_SLICES-1:0]                 slice_csr_maint_done;
  logic          [NUM_SLICES-1:0][   KN_WAYS-1:0] slice_csr_way_power;
  logic          [NUM_SLICES-1:0]                 csr_slice_inject;
  kn_inject_t                                     csr_slice_inject_cfg;
  logic          [NUM_SLICES-1:0]                 slice_csr_inject_done;
  logic          [NUM_SLICES-1:0]                 csr_slice_stat_req;
  kn_stat_req_t                                   csr_slice_stat_req_info;
  logic          [NUM_SLICES-1:0]                 slice_csr_stat_valid;
  logic          [NUM_SLICES-1:0][          63:0] slice_csr_stat_data;
  logic          [NUM_SLICES-1:0]                 slice_csr_err_valid;
  kn_err_t       [NUM_SLICES-1:0]                 slice_csr_err;
  logic          [NUM_SLICES-1:0]                 csr_slice_err_ready;
  logic                                           init_done_all;

  // The slices are built for the sizes of kn_cfg_pkg, so the parameters must
  // name the same configuration
  if (NUM_PORTS != kn_cfg_pkg::NUM_PORTS || NUM_CORE_PORTS != kn_cfg_pkg::NUM_CORE_PORTS ||
      NUM_SLICES != kn_cfg_pkg::NUM_SLICES || NUM_SETS != kn_cfg_pkg::NUM_SETS) begin : g_size_check
    $fatal(1, "kn_top parameters differ from the sizes in kn_cfg_pkg");
  end

  kn_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Ports stay closed until every slice has initialized its tags
  assign init_done_all = &slice_csr_init_done;

  kn_dist #(
      .NUM_PORTS     (NUM_PORTS),
      .NUM_CORE_PORTS(NUM_CORE_PORTS),
      .NUM_SLICES    (NUM_SLICES)
  ) u_dist (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .init_done_i              (init_done_all),
      .s_axi_awvalid_i          (s_axi_awvalid_i),
      .s_axi_awready_o          (s_axi_awready_o),
      .s_axi_awid_i             (s_axi_awid_i),
      .s_axi_awaddr_i           (s_axi_awaddr_i),
      .s_axi_awlen_i            (s_axi_awlen_i),
      .s_axi_awsize_i           (s_axi_awsize_i),
      .s_axi_awburst_i          (s_axi_awburst_i),
      .s_axi_awlock_i           (s_axi_awlock_i),
      .s_axi_awuser_i           (s_axi_awuser_i),
      .s_axi_wvalid_i           (s_axi_wvalid_i),
      .s_axi_wready_o           (s_axi_wready_o),
      .s_axi_wdata_i            (s_axi_wdata_i),
      .s_axi_wstrb_i            (s_axi_wstrb_i),
      .s_axi_wlast_i            (s_axi_wlast_i),
      .s_axi_bvalid_o           (s_axi_bvalid_o),
      .s_axi_bready_i           (s_axi_bready_i),
      .s_axi_bid_o              (s_axi_bid_o),
      .s_axi_bresp_o            (s_axi_bresp_o),
      .s_axi_buser_o            (s_axi_buser_o),
      .s_axi_arvalid_i          (s_axi_arvalid_i),
      .s_axi_arready_o          (s_axi_arready_o),
      .s_axi_arid_i             (s_axi_arid_i),
      .s_axi_araddr_i           (s_axi_araddr_i),
      .s_axi_arlen_i            (s_axi_arlen_i),
      .s_axi_arsize_i           (s_axi_arsize_i),
      .s_axi_arburst_i          (s_axi_arburst_i),
      .s_axi_arlock_i           (s_axi_arlock_i),
      .s_axi_aruser_i           (s_axi_aruser_i),
      .s_axi_rvalid_o           (s_axi_rvalid_o),
      .s_axi_rready_i           (s_axi_rready_i),
      .s_axi_rid_o              (s_axi_rid_o),
      .s_axi_rdata_o            (s_axi_rdata_o),
      .s_axi_rresp_o            (s_axi_rresp_o),
      .s_axi_rlast_o            (s_axi_rlast_o),
      .dist_slice_rd_valid_o    (dist_slice_rd_valid),
      .dist_slice_rd_hdr_o      (dist_slice_rd_hdr),
      .dist_slice_wr_valid_o    (dist_slice_wr_valid),
      .dist_slice_wr_hdr_o      (dist_slice_wr_hdr),
      .dist_slice_wr_data_o     (dist_slice_wr_data),
      .slice_dist_rd_credit_i   (slice_dist_rd_credit),
      .slice_dist_wr_credit_i   (slice_dist_wr_credit),
      .slice_dist_wdata_credit_i(slice_dist_wdata_credit),
      .slice_dist_rdata_valid_i (slice_dist_rdata_valid),
      .slice_dist_rdata_i       (slice_dist_rdata),
      .slice_dist_ack_valid_i   (slice_dist_ack_valid),
      .slice_dist_ack_i         (slice_dist_ack),
      .dist_slice_rdata_credit_o(dist_slice_rdata_credit),
      .dist_slice_ack_credit_o  (dist_slice_ack_credit)
  );

  kn_csr #(
      .NUM_PORTS     (NUM_PORTS),
      .NUM_CORE_PORTS(NUM_CORE_PORTS),
      .NUM_SLICES    (NUM_SLICES),
      .NUM_SETS      (NUM_SETS)
  ) u_csr (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .apb_psel_i               (apb_psel_i),
      .apb_penable_i            (apb_penable_i),
      .apb_paddr_i              (apb_paddr_i),
      .apb_pwrite_i             (apb_pwrite_i),
      .apb_pwdata_i             (apb_pwdata_i),
      .apb_pstrb_i              (apb_pstrb_i),
      .apb_pprot_i              (apb_pprot_i),
      .apb_prdata_o             (apb_prdata_o),
      .apb_pready_o             (apb_pready_o),
      .apb_pslverr_o            (apb_pslverr_o),
      .irq_o                    (irq_o),
      .slice_csr_init_done_i    (slice_csr_init_done),
      .csr_slice_part_wr_o      (csr_slice_part_wr),
      .csr_slice_part_wr_reg_o  (csr_slice_part_wr_reg),
      .csr_slice_part_wr_idx_o  (csr_slice_part_wr_idx),
      .csr_slice_part_wr_cfg_o  (csr_slice_part_wr_cfg),
      .csr_slice_cfg_o          (csr_slice_cfg),
      .csr_slice_maint_start_o  (csr_slice_maint_start),
      .csr_slice_maint_cmd_o    (csr_slice_maint_cmd),
      .slice_csr_maint_done_i   (slice_csr_maint_done),
      .slice_csr_way_power_i    (slice_csr_way_power),
      .csr_slice_inject_o       (csr_slice_inject),
      .csr_slice_inject_cfg_o   (csr_slice_inject_cfg),
      .slice_csr_inject_done_i  (slice_csr_inject_done),
      .csr_slice_stat_req_o     (csr_slice_stat_req),
      .csr_slice_stat_req_info_o(csr_slice_stat_req_info),
      .slice_csr_stat_valid_i   (slice_csr_stat_valid),
      .slice_csr_stat_data_i    (slice_csr_stat_data),
      .slice_csr_err_valid_i    (slice_csr_err_valid),
      .slice_csr_err_i          (slice_csr_err),
      .csr_slice_err_ready_o    (csr_slice_err_ready)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NUM_PORTS-1:0] rd_valid;
    logic [NUM_PORTS-1:0] wr_valid;

    // Request network: port flits are broadcast, valid picks the slice
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign rd_valid[p] = dist_slice_rd_valid[p][s];
      assign wr_valid[p] = dist_slice_wr_valid[p][s];
    end

    kn_slice u_slice (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_sync_n),
        .slice_idx_i              (KN_SLICE_W'(s)),
        .dist_slice_rd_valid_i    (rd_valid),
        .dist_slice_rd_hdr_i      (dist_slice_rd_hdr),
        .dist_slice_wr_valid_i    (wr_valid),
        .dist_slice_wr_hdr_i      (dist_slice_wr_hdr),
        .dist_slice_wr_data_i     (dist_slice_wr_data),
        .slice_dist_rd_credit_o   (slice_dist_rd_credit[s]),
        .slice_dist_wr_credit_o   (slice_dist_wr_credit[s]),
        .slice_dist_wdata_credit_o(slice_dist_wdata_credit[s]),
        .slice_dist_rdata_valid_o (slice_dist_rdata_valid[s]),
        .slice_dist_rdata_o       (slice_dist_rdata[s]),
        .dist_slice_rdata_credit_i(dist_slice_rdata_credit[s]),
        .slice_dist_ack_valid_o   (slice_dist_ack_valid[s]),
        .slice_dist_ack_o         (slice_dist_ack[s]),
        .dist_slice_ack_credit_i  (dist_slice_ack_credit[s]),
        .m_axi_awvalid_o          (m_axi_awvalid_o[s]),
        .m_axi_awready_i          (m_axi_awready_i[s]),
        .m_axi_awid_o             (m_axi_awid_o[s]),
        .m_axi_awaddr_o           (m_axi_awaddr_o[s]),
        .m_axi_awlen_o            (m_axi_awlen_o[s]),
        .m_axi_awsize_o           (m_axi_awsize_o[s]),
        .m_axi_awburst_o          (m_axi_awburst_o[s]),
        .m_axi_awcache_o          (m_axi_awcache_o[s]),
        .m_axi_awprot_o           (m_axi_awprot_o[s]),
        .m_axi_wvalid_o           (m_axi_wvalid_o[s]),
        .m_axi_wready_i           (m_axi_wready_i[s]),
        .m_axi_wdata_o            (m_axi_wdata_o[s]),
        .m_axi_wstrb_o            (m_axi_wstrb_o[s]),
        .m_axi_wlast_o            (m_axi_wlast_o[s]),
        .m_axi_bvalid_i           (m_axi_bvalid_i[s]),
        .m_axi_bready_o           (m_axi_bready_o[s]),
        .m_axi_bid_i              (m_axi_bid_i[s]),
        .m_axi_bresp_i            (m_axi_bresp_i[s]),
        .m_axi_arvalid_o          (m_axi_arvalid_o[s]),
        .m_axi_arready_i          (m_axi_arready_i[s]),
        .m_axi_arid_o             (m_axi_arid_o[s]),
        .m_axi_araddr_o           (m_axi_araddr_o[s]),
        .m_axi_arlen_o            (m_axi_arlen_o[s]),
        .m_axi_arsize_o           (m_axi_arsize_o[s]),
        .m_axi_arburst_o          (m_axi_arburst_o[s]),
        .m_axi_arcache_o          (m_axi_arcache_o[s]),
        .m_axi_arprot_o           (m_axi_arprot_o[s]),
        .m_axi_rvalid_i           (m_axi_rvalid_i[s]),
        .m_axi_rready_o           (m_axi_rready_o[s]),
        .m_axi_rid_i              (m_axi_rid_i[s]),
        .m_axi_rdata_i            (m_axi_rdata_i[s]),
        .m_axi_rresp_i            (m_axi_rresp_i[s]),
        .m_axi_rlast_i            (m_axi_rlast_i[s]),
        .slice_csr_init_done_o    (slice_csr_init_done[s]),
        .csr_slice_part_wr_i      (csr_slice_part_wr),
        .csr_slice_part_wr_reg_i  (csr_slice_part_wr_reg),
        .csr_slice_part_wr_idx_i  (csr_slice_part_wr_idx),
        .csr_slice_part_wr_cfg_i  (csr_slice_part_wr_cfg),
        .csr_slice_cfg_i          (csr_slice_cfg),
        .csr_slice_maint_start_i  (csr_slice_maint_start),
        .csr_slice_maint_cmd_i    (csr_slice_maint_cmd),
        .slice_csr_maint_done_o   (slice_csr_maint_done[s]),
        .slice_csr_way_power_o    (slice_csr_way_power[s]),
        .csr_slice_inject_i       (csr_slice_inject[s]),
        .csr_slice_inject_cfg_i   (csr_slice_inject_cfg),
        .slice_csr_inject_done_o  (slice_csr_inject_done[s]),
        .csr_slice_stat_req_i     (csr_slice_stat_req[s]),
        .csr_slice_stat_req_info_i(csr_slice_stat_req_info),
        .slice_csr_stat_valid_o   (slice_csr_stat_valid[s]),
        .slice_csr_stat_data_o    (slice_csr_stat_data[s]),
        .slice_csr_err_valid_o    (slice_csr_err_valid[s]),
        .slice_csr_err_o          (slice_csr_err[s]),
        .csr_slice_err_ready_i    (csr_slice_err_ready[s])
    );
  end

endmodule
