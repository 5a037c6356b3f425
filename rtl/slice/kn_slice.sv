// One cache slice: ingress, tag pipeline, MSHRs, data banks, memory master
// and maintenance, owning every line that hashes to it. The slice takes its
// sizes from kn_cfg_pkg, which the build's file list chooses, rather than from
// parameters, so every slice of a build is one module and a simulator or
// synthesis run can compile it once.
module kn_slice
  import kn_pkg::*;
  import kn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tied off by the top, so every slice is one module
    input logic [KN_SLICE_W-1:0] slice_idx_i,

    // Request network
    input  logic        [NUM_PORTS-1:0] dist_slice_rd_valid_i,
    input  kn_req_hdr_t [NUM_PORTS-1:0] dist_slice_rd_hdr_i,
    input  logic        [NUM_PORTS-1:0] dist_slice_wr_valid_i,
    input  kn_req_hdr_t [NUM_PORTS-1:0] dist_slice_wr_hdr_i,
    input  kn_wdata_t   [NUM_PORTS-1:0] dist_slice_wr_data_i,
    output logic        [NUM_PORTS-1:0] slice_dist_rd_credit_o,
    output logic        [NUM_PORTS-1:0] slice_dist_wr_credit_o,
    output logic        [NUM_PORTS-1:0] slice_dist_wdata_credit_o,

    // Response network
    output logic                         slice_dist_rdata_valid_o,
    output kn_rsp_data_t                 slice_dist_rdata_o,
    input  logic         [NUM_PORTS-1:0] dist_slice_rdata_credit_i,
    output logic                         slice_dist_ack_valid_o,
    output kn_rsp_ack_t                  slice_dist_ack_o,
    input  logic         [NUM_PORTS-1:0] dist_slice_ack_credit_i,

    // Memory port
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [KN_MEM_ID_W-1:0] m_axi_awid_o,
    output logic [  KN_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    output logic [  KN_DATA_W-1:0] m_axi_wdata_o,
    output logic [  KN_STRB_W-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    input  logic [KN_MEM_ID_W-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic [KN_MEM_ID_W-1:0] m_axi_arid_o,
    output logic [  KN_ADDR_W-1:0] m_axi_araddr_o,
    output logic [            7:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [            3:0] m_axi_arcache_o,
    output logic [            2:0] m_axi_arprot_o,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    input  logic [KN_MEM_ID_W-1:0] m_axi_rid_i,
    input  logic [  KN_DATA_W-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,

    // Register block
    output logic                          slice_csr_init_done_o,
    input  logic                          csr_slice_part_wr_i,
    input  logic                          csr_slice_part_wr_reg_i,
    input  logic          [KN_PART_W-1:0] csr_slice_part_wr_idx_i,
    input  kn_part_cfg_t                  csr_slice_part_wr_cfg_i,
    input  kn_slice_cfg_t                 csr_slice_cfg_i,
    input  logic                          csr_slice_maint_start_i,
    input  kn_maint_cmd_t                 csr_slice_maint_cmd_i,
    output logic                          slice_csr_maint_done_o,
    output logic          [  KN_WAYS-1:0] slice_csr_way_power_o,
    input  logic                          csr_slice_inject_i,
    input  kn_inject_t                    csr_slice_inject_cfg_i,
    output logic                          slice_csr_inject_done_o,
    input  logic                          csr_slice_stat_req_i,
    input  kn_stat_req_t                  csr_slice_stat_req_info_i,
    output logic                          slice_csr_stat_valid_o,
    output logic          [         63:0] slice_csr_stat_data_o,
    output logic                          slice_csr_err_valid_o,
    output kn_err_t                       slice_csr_err_o,
    input  logic                          csr_slice_err_ready_i
);

  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned ErrSources = 3;

  // From ingress
  logic                                                    ingress_tagpipe_replay_pop;
  logic                                                    ingress_tagpipe_valid;
  kn_pipe_op_t                                             ingress_tagpipe_op;
  logic                                                    ingress_mshr_inval_ready;
  logic                                                    ingress_maint_ready;
  logic                                                    ingress_data_fix_ready;
  kn_wdata_t                                               ingress_data_wdb_rd_data;

  // From the tag pipe
  logic                                                    tagpipe_ingress_init_done;
  logic                                                    tagpipe_ingress_admit;
  logic                                                    tagpipe_ingress_replay_valid;
  kn_pipe_op_t                                             tagpipe_ingress_replay_op;
  logic                                                    tagpipe_ingress_wdb_free;
  logic                      [               KN_WDB_W-1:0] tagpipe_ingress_wdb_free_idx;
  logic                                                    tagpipe_ingress_miss_alloc;
  logic                      [              KN_PART_W-1:0] tagpipe_ingress_miss_part;
  logic                      [                  SET_W-1:0] tagpipe_mshr_set_t1;
  logic                      [              KN_LINE_W-1:0] tagpipe_mshr_line_t2;
  logic                                                    tagpipe_mshr_alloc_t4;
  kn_mshr_alloc_t                                          tagpipe_mshr_alloc_info_t4;
  logic                                                    tagpipe_mshr_append_t4;
  logic                      [              KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4;
  kn_sec_t                                                 tagpipe_mshr_sec_t4;
  logic                                                    tagpipe_mshr_inval_done_t4;
  logic                      [              KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4;
  logic                      [              KN_LINE_W-1:0] tagpipe_mem_line_t2;
  logic                                                    tagpipe_mem_wr_alloc_t4;
  kn_mem_wr_alloc_t                                        tagpipe_mem_wr_alloc_info_t4;
  logic                                                    tagpipe_mem_fwd_pin_t4;
  logic                      [                KN_WB_W-1:0] tagpipe_mem_fwd_pin_idx_t4;
  logic                      [                  SET_W-1:0] tagpipe_data_set_t2;
  logic                                                    tagpipe_data_rsp_reserve_t4;
  logic                                                    tagpipe_data_ack_reserve_t4;
  logic                                                    tagpipe_data_ack_t4;
  kn_rsp_ack_t                                             tagpipe_data_ack_info_t4;
  logic                                                    tagpipe_data_valid_t5;
  kn_data_op_t                                             tagpipe_data_op_t5;
  logic                                                    tagpipe_maint_commit;
  logic                                                    tagpipe_maint_replay;
  logic                      [                KN_WAYS-1:0] tagpipe_maint_way_init_done;
  logic                                                    tagpipe_csr_inject_done;
  logic                                                    tagpipe_csr_stat_valid;
  logic                      [                       63:0] tagpipe_csr_stat_data;
  logic                                                    tagpipe_err_valid;
  kn_err_t                                                 tagpipe_err;

  // From the MSHRs
  logic                                                    mshr_tagpipe_hit_t2;
  logic                      [              KN_MSHR_W-1:0] mshr_tagpipe_idx_t2;
  logic                                                    mshr_tagpipe_no_alloc_t2;
  logic                                                    mshr_tagpipe_wr_reserved_t2;
  logic                                                    mshr_tagpipe_merging_t2;
  logic                                                    mshr_tagpipe_sec_full_t2;
  logic                      [                 KN_SEC_W:0] mshr_tagpipe_sec_count_t2;
  logic                      [                KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2;
  logic                      [                KN_WAYS-1:0] tagpipe_mshr_repair_ways_t2;
  logic                                                    mshr_tagpipe_repair_t2;
  kn_mshr_alloc_t                                          mshr_tagpipe_repair_info_t2;
  logic                      [                KN_MSHR_W:0] mshr_tagpipe_free_count_t3;
  logic                      [              KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4;
  logic                                                    tagpipe_mshr_repair_done_t4;
  logic                                                    mshr_tagpipe_retire;
  logic                      [              KN_MSHR_W-1:0] mshr_tagpipe_retire_idx;
  logic                      [              KN_LINE_W-1:0] mshr_tagpipe_retire_line;
  kn_mshr_info_t                                           mshr_data_info;
  logic                                                    mshr_data_sec_valid;
  kn_sec_t                                                 mshr_data_sec;
  logic                                                    mshr_data_sec_last;
  logic                                                    mshr_ingress_inval_valid;
  kn_pipe_op_t                                             mshr_ingress_inval_op;
  logic                                                    mshr_mem_req_valid;
  kn_mshr_pkg::kn_mshr_req_t                               mshr_mem_req;
  logic                      [              KN_LINE_W-1:0] mshr_mem_line;

  // From the memory master
  logic                                                    mem_tagpipe_wb_hit_t2;
  logic                                                    mem_tagpipe_wb_fwd_t2;
  logic                      [                KN_WB_W-1:0] mem_tagpipe_wb_fwd_idx_t2;
  logic                                                    mem_tagpipe_trk_hit_t2;
  logic                      [                  KN_WB_W:0] mem_tagpipe_wb_free_count_t2;
  logic                      [                KN_MTRK_W:0] mem_tagpipe_trk_free_count_t2;
  logic                      [                KN_WB_W-1:0] mem_tagpipe_wb_idx_t4;
  logic                      [              KN_MTRK_W-1:0] mem_tagpipe_trk_idx_t4;
  logic                                                    mem_tagpipe_fill;
  logic                                                    mem_tagpipe_wb_freed;
  logic                                                    mem_tagpipe_trk_freed;
  logic                      [              KN_LINE_W-1:0] mem_tagpipe_trk_freed_line;
  logic                                                    mem_data_fill_valid;
  kn_fill_t                                                mem_data_fill;
  logic                      [          KN_MTRK_DEPTH-1:0] mem_maint_trk_busy;
  logic                                                    mem_csr_stat_valid;
  logic                      [                       63:0] mem_csr_stat_data;
  logic                                                    mem_err_valid;
  kn_err_t                                                 mem_err;
  logic                                                    mem_mshr_req_ready;
  logic                                                    mem_mshr_req_blocked;
  logic                      [              KN_MSHR_W-1:0] mem_mshr_fill_idx;
  logic                      [              KN_MSHR_W-1:0] mem_mshr_line_idx;

  // From the data array
  logic                      [                KN_WAYS-1:0] data_tagpipe_locked_ways_t2;
  logic                                                    data_tagpipe_rmw_done;
  logic                      [                  SET_W-1:0] data_tagpipe_rmw_done_set;
  logic                      [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_rsp_free;
  logic                      [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_ack_free;
  logic                                                    data_tagpipe_merge_wait;
  logic                                                    data_tagpipe_rsp_freed;
  logic                                                    data_ingress_wdb_rd;
  logic                      [               KN_WDB_W-1:0] data_ingress_wdb_rd_idx;
  logic                                                    data_ingress_wdb_free;
  logic                      [               KN_WDB_W-1:0] data_ingress_wdb_free_idx;
  logic                                                    data_ingress_fix_valid;
  logic                      [           KN_SET_W_MAX-1:0] data_ingress_fix_set;
  logic                      [               KN_WAY_W-1:0] data_ingress_fix_way;
  logic                                                    data_ingress_bubble_req;
  logic                                                    data_mem_fill_ready;
  logic                                                    data_mshr_merge_start;
  logic                      [              KN_MSHR_W-1:0] data_mshr_merge_idx;
  logic                                                    data_mshr_sec_pop;
  logic                                                    data_mshr_merge_done;
  logic                      [              KN_MSHR_W-1:0] data_mshr_merge_done_idx;
  logic                                                    data_mshr_merge_err;
  logic                                                    data_mem_wb_valid;
  kn_wb_data_t                                             data_mem_wb;
  logic                                                    data_csr_inject_done;
  logic                                                    data_err_valid;
  kn_err_t                                                 data_err;
  logic                                                    maint_ingress_valid;
  kn_pipe_op_t                                             maint_ingress_op;
  kn_maint_cmd_t                                           maint_tagpipe_cmd;
  logic                      [                KN_WAYS-1:0] maint_tagpipe_alloc_ways;
  logic                      [                KN_WAYS-1:0] maint_tagpipe_pwr_down;
  logic                      [                KN_WAYS-1:0] maint_tagpipe_way_init;
  logic                      [                KN_WAYS-1:0] maint_data_pwr_down;

  logic                      [           KN_MAX_PORTS-1:0] rdata_credit;
  logic                      [           KN_MAX_PORTS-1:0] ack_credit;
  logic                      [             ErrSources-1:0] err_valid;
  logic                      [             ErrSources-1:0] err_ready;
  logic                      [             ErrSources-1:0] err_gnt;
  kn_err_t                                                 err_sel;

  // Response credits arrive per request port
  assign rdata_credit = KN_MAX_PORTS'(dist_slice_rdata_credit_i);
  assign ack_credit   = KN_MAX_PORTS'(dist_slice_ack_credit_i);

  kn_ingress #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CORE_PORTS(NUM_CORE_PORTS)
  ) u_ingress (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .dist_ingress_rd_valid_i       (dist_slice_rd_valid_i),
      .dist_ingress_rd_hdr_i         (dist_slice_rd_hdr_i),
      .dist_ingress_wr_valid_i       (dist_slice_wr_valid_i),
      .dist_ingress_wr_hdr_i         (dist_slice_wr_hdr_i),
      .dist_ingress_wr_data_i        (dist_slice_wr_data_i),
      .ingress_dist_rd_credit_o      (slice_dist_rd_credit_o),
      .ingress_dist_wr_credit_o      (slice_dist_wr_credit_o),
      .ingress_dist_wdata_credit_o   (slice_dist_wdata_credit_o),
      .tagpipe_ingress_init_done_i   (tagpipe_ingress_init_done),
      .tagpipe_ingress_admit_i       (tagpipe_ingress_admit),
      .tagpipe_ingress_replay_valid_i(tagpipe_ingress_replay_valid),
      .tagpipe_ingress_replay_op_i   (tagpipe_ingress_replay_op),
      .ingress_tagpipe_replay_pop_o  (ingress_tagpipe_replay_pop),
      .ingress_tagpipe_valid_o       (ingress_tagpipe_valid),
      .ingress_tagpipe_op_o          (ingress_tagpipe_op),
      .tagpipe_ingress_wdb_free_i    (tagpipe_ingress_wdb_free),
      .tagpipe_ingress_wdb_free_idx_i(tagpipe_ingress_wdb_free_idx),
      .tagpipe_ingress_miss_alloc_i  (tagpipe_ingress_miss_alloc),
      .tagpipe_ingress_miss_part_i   (tagpipe_ingress_miss_part),
      .mshr_ingress_inval_valid_i    (mshr_ingress_inval_valid),
      .mshr_ingress_inval_op_i       (mshr_ingress_inval_op),
      .ingress_mshr_inval_ready_o    (ingress_mshr_inval_ready),
      .maint_ingress_valid_i         (maint_ingress_valid),
      .maint_ingress_op_i            (maint_ingress_op),
      .ingress_maint_ready_o         (ingress_maint_ready),
      .data_ingress_fix_valid_i      (data_ingress_fix_valid),
      .data_ingress_fix_set_i        (data_ingress_fix_set),
      .data_ingress_fix_way_i        (data_ingress_fix_way),
      .ingress_data_fix_ready_o      (ingress_data_fix_ready),
      .data_ingress_bubble_req_i     (data_ingress_bubble_req),
      .data_ingress_wdb_rd_i         (data_ingress_wdb_rd),
      .data_ingress_wdb_rd_idx_i     (data_ingress_wdb_rd_idx),
      .ingress_data_wdb_rd_data_o    (ingress_data_wdb_rd_data),
      .data_ingress_wdb_free_i       (data_ingress_wdb_free),
      .data_ingress_wdb_free_idx_i   (data_ingress_wdb_free_idx),
      .csr_part_wr_i                 (csr_slice_part_wr_i),
      .csr_part_wr_reg_i             (csr_slice_part_wr_reg_i),
      .csr_part_wr_idx_i             (csr_slice_part_wr_idx_i),
      .csr_part_wr_cfg_i             (csr_slice_part_wr_cfg_i),
      .csr_slice_cfg_i               (csr_slice_cfg_i)
  );

  kn_tagpipe #(
      .NUM_SETS(NUM_SETS)
  ) u_tagpipe (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .ingress_tagpipe_valid_i        (ingress_tagpipe_valid),
      .ingress_tagpipe_op_i           (ingress_tagpipe_op),
      .tagpipe_ingress_init_done_o    (tagpipe_ingress_init_done),
      .tagpipe_ingress_admit_o        (tagpipe_ingress_admit),
      .tagpipe_ingress_replay_valid_o (tagpipe_ingress_replay_valid),
      .tagpipe_ingress_replay_op_o    (tagpipe_ingress_replay_op),
      .ingress_tagpipe_replay_pop_i   (ingress_tagpipe_replay_pop),
      .tagpipe_ingress_wdb_free_o     (tagpipe_ingress_wdb_free),
      .tagpipe_ingress_wdb_free_idx_o (tagpipe_ingress_wdb_free_idx),
      .tagpipe_ingress_miss_alloc_o   (tagpipe_ingress_miss_alloc),
      .tagpipe_ingress_miss_part_o    (tagpipe_ingress_miss_part),
      .tagpipe_mshr_set_t1_o          (tagpipe_mshr_set_t1),
      .tagpipe_mshr_line_t2_o         (tagpipe_mshr_line_t2),
      .mshr_tagpipe_hit_t2_i          (mshr_tagpipe_hit_t2),
      .mshr_tagpipe_idx_t2_i          (mshr_tagpipe_idx_t2),
      .mshr_tagpipe_no_alloc_t2_i     (mshr_tagpipe_no_alloc_t2),
      .mshr_tagpipe_wr_reserved_t2_i  (mshr_tagpipe_wr_reserved_t2),
      .mshr_tagpipe_merging_t2_i      (mshr_tagpipe_merging_t2),
      .mshr_tagpipe_sec_full_t2_i     (mshr_tagpipe_sec_full_t2),
      .mshr_tagpipe_sec_count_t2_i    (mshr_tagpipe_sec_count_t2),
      .mshr_tagpipe_pending_ways_t2_i (mshr_tagpipe_pending_ways_t2),
      .tagpipe_mshr_repair_ways_t2_o  (tagpipe_mshr_repair_ways_t2),
      .mshr_tagpipe_repair_t2_i       (mshr_tagpipe_repair_t2),
      .mshr_tagpipe_repair_info_t2_i  (mshr_tagpipe_repair_info_t2),
      .mshr_tagpipe_free_count_t2_i   (mshr_tagpipe_free_count_t3),
      .tagpipe_mshr_alloc_t4_o        (tagpipe_mshr_alloc_t4),
      .tagpipe_mshr_alloc_info_t4_o   (tagpipe_mshr_alloc_info_t4),
      .tagpipe_mshr_append_t4_o       (tagpipe_mshr_append_t4),
      .tagpipe_mshr_append_idx_t4_o   (tagpipe_mshr_append_idx_t4),
      .tagpipe_mshr_sec_t4_o          (tagpipe_mshr_sec_t4),
      .mshr_tagpipe_alloc_idx_t4_i    (mshr_tagpipe_alloc_idx_t4),
      .tagpipe_mshr_repair_done_t4_o  (tagpipe_mshr_repair_done_t4),
      .tagpipe_mshr_inval_done_t4_o   (tagpipe_mshr_inval_done_t4),
      .tagpipe_mshr_inval_idx_t4_o    (tagpipe_mshr_inval_idx_t4),
      .tagpipe_mem_line_t2_o          (tagpipe_mem_line_t2),
      .mem_tagpipe_wb_hit_t2_i        (mem_tagpipe_wb_hit_t2),
      .mem_tagpipe_wb_fwd_t2_i        (mem_tagpipe_wb_fwd_t2),
      .mem_tagpipe_wb_fwd_idx_t2_i    (mem_tagpipe_wb_fwd_idx_t2),
      .mem_tagpipe_trk_hit_t2_i       (mem_tagpipe_trk_hit_t2),
      .mem_tagpipe_wb_free_count_t2_i (mem_tagpipe_wb_free_count_t2),
      .mem_tagpipe_trk_free_count_t2_i(mem_tagpipe_trk_free_count_t2),
      .tagpipe_mem_wr_alloc_t4_o      (tagpipe_mem_wr_alloc_t4),
      .tagpipe_mem_wr_alloc_info_t4_o (tagpipe_mem_wr_alloc_info_t4),
      .mem_tagpipe_wb_idx_t4_i        (mem_tagpipe_wb_idx_t4),
      .mem_tagpipe_trk_idx_t4_i       (mem_tagpipe_trk_idx_t4),
      .tagpipe_mem_fwd_pin_t4_o       (tagpipe_mem_fwd_pin_t4),
      .tagpipe_mem_fwd_pin_idx_t4_o   (tagpipe_mem_fwd_pin_idx_t4),
      .tagpipe_data_set_t2_o          (tagpipe_data_set_t2),
      .data_tagpipe_locked_ways_t2_i  (data_tagpipe_locked_ways_t2),
      .data_tagpipe_rsp_free_i        (data_tagpipe_rsp_free),
      .data_tagpipe_ack_free_i        (data_tagpipe_ack_free),
      .data_tagpipe_merge_wait_i      (data_tagpipe_merge_wait),
      .tagpipe_data_rsp_reserve_t4_o  (tagpipe_data_rsp_reserve_t4),
      .tagpipe_data_ack_reserve_t4_o  (tagpipe_data_ack_reserve_t4),
      .tagpipe_data_ack_t4_o          (tagpipe_data_ack_t4),
      .tagpipe_data_ack_info_t4_o     (tagpipe_data_ack_info_t4),
      .tagpipe_data_valid_t5_o        (tagpipe_data_valid_t5),
      .tagpipe_data_op_t5_o           (tagpipe_data_op_t5),
      .mshr_tagpipe_retire_i          (mshr_tagpipe_retire),
      .mshr_tagpipe_retire_idx_i      (mshr_tagpipe_retire_idx),
      .mshr_tagpipe_retire_line_i     (mshr_tagpipe_retire_line),
      .data_tagpipe_merge_done_i      (data_mshr_merge_done),
      .data_tagpipe_merge_done_idx_i  (data_mshr_merge_done_idx),
      .data_tagpipe_merge_err_i       (data_mshr_merge_err),
      .mem_tagpipe_fill_i             (mem_tagpipe_fill),
      .mem_tagpipe_fill_err_i         (mem_data_fill.resp inside {KN_RESP_SLVERR, KN_RESP_DECERR}),
      .mem_tagpipe_wb_freed_i         (mem_tagpipe_wb_freed),
      .mem_tagpipe_trk_freed_i        (mem_tagpipe_trk_freed),
      .mem_tagpipe_trk_freed_line_i   (mem_tagpipe_trk_freed_line),
      .data_tagpipe_rmw_done_i        (data_tagpipe_rmw_done),
      .data_tagpipe_rmw_done_set_i    (data_tagpipe_rmw_done_set),
      .data_tagpipe_rsp_freed_i       (data_tagpipe_rsp_freed),
      .tagpipe_maint_commit_o         (tagpipe_maint_commit),
      .tagpipe_maint_replay_o         (tagpipe_maint_replay),
      .maint_tagpipe_cmd_i            (maint_tagpipe_cmd),
      .maint_tagpipe_alloc_ways_i     (maint_tagpipe_alloc_ways),
      .maint_tagpipe_pwr_down_i       (maint_tagpipe_pwr_down),
      .maint_tagpipe_way_init_i       (maint_tagpipe_way_init),
      .tagpipe_maint_way_init_done_o  (tagpipe_maint_way_init_done),
      .csr_part_wr_i                  (csr_slice_part_wr_i),
      .csr_part_wr_idx_i              (csr_slice_part_wr_idx_i),
      .csr_part_wr_cfg_i              (csr_slice_part_wr_cfg_i),
      .csr_inject_i                   (csr_slice_inject_i),
      .csr_inject_cfg_i               (csr_slice_inject_cfg_i),
      .tagpipe_csr_inject_done_o      (tagpipe_csr_inject_done),
      .csr_stat_req_i                 (csr_slice_stat_req_i),
      .csr_stat_req_info_i            (csr_slice_stat_req_info_i),
      .tagpipe_csr_stat_valid_o       (tagpipe_csr_stat_valid),
      .tagpipe_csr_stat_data_o        (tagpipe_csr_stat_data),
      .tagpipe_err_valid_o            (tagpipe_err_valid),
      .tagpipe_err_o                  (tagpipe_err),
      .err_tagpipe_ready_i            (err_ready[0])
  );

  kn_mshr #(
      .NUM_SETS(NUM_SETS)
  ) u_mshr (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .tagpipe_mshr_set_t1_i         (tagpipe_mshr_set_t1),
      .tagpipe_mshr_line_t2_i        (tagpipe_mshr_line_t2),
      .mshr_tagpipe_hit_t2_o         (mshr_tagpipe_hit_t2),
      .mshr_tagpipe_idx_t2_o         (mshr_tagpipe_idx_t2),
      .mshr_tagpipe_no_alloc_t2_o    (mshr_tagpipe_no_alloc_t2),
      .mshr_tagpipe_wr_reserved_t2_o (mshr_tagpipe_wr_reserved_t2),
      .mshr_tagpipe_merging_t2_o     (mshr_tagpipe_merging_t2),
      .mshr_tagpipe_sec_full_t2_o    (mshr_tagpipe_sec_full_t2),
      .mshr_tagpipe_sec_count_t2_o   (mshr_tagpipe_sec_count_t2),
      .mshr_tagpipe_pending_ways_t2_o(mshr_tagpipe_pending_ways_t2),
      .tagpipe_mshr_repair_ways_t2_i (tagpipe_mshr_repair_ways_t2),
      .mshr_tagpipe_repair_t2_o      (mshr_tagpipe_repair_t2),
      .mshr_tagpipe_repair_info_t2_o (mshr_tagpipe_repair_info_t2),
      // The tag pipe reads the T3 count
      // verilator lint_off PINCONNECTEMPTY
      .mshr_tagpipe_free_count_t2_o  (),
      // verilator lint_on PINCONNECTEMPTY
      .mshr_tagpipe_free_count_t3_o  (mshr_tagpipe_free_count_t3),
      .tagpipe_mshr_alloc_t4_i       (tagpipe_mshr_alloc_t4),
      .tagpipe_mshr_alloc_info_t4_i  (tagpipe_mshr_alloc_info_t4),
      .tagpipe_mshr_append_t4_i      (tagpipe_mshr_append_t4),
      .tagpipe_mshr_append_idx_t4_i  (tagpipe_mshr_append_idx_t4),
      .tagpipe_mshr_sec_t4_i         (tagpipe_mshr_sec_t4),
      .mshr_tagpipe_alloc_idx_t4_o   (mshr_tagpipe_alloc_idx_t4),
      .tagpipe_mshr_repair_done_t4_i (tagpipe_mshr_repair_done_t4),
      .tagpipe_mshr_inval_done_t4_i  (tagpipe_mshr_inval_done_t4),
      .tagpipe_mshr_inval_idx_t4_i   (tagpipe_mshr_inval_idx_t4),
      .mshr_tagpipe_retire_o         (mshr_tagpipe_retire),
      .mshr_tagpipe_retire_idx_o     (mshr_tagpipe_retire_idx),
      .mshr_tagpipe_retire_line_o    (mshr_tagpipe_retire_line),
      .data_mshr_merge_start_i       (data_mshr_merge_start),
      .data_mshr_merge_idx_i         (data_mshr_merge_idx),
      .mshr_data_info_o              (mshr_data_info),
      .mshr_data_sec_valid_o         (mshr_data_sec_valid),
      .mshr_data_sec_o               (mshr_data_sec),
      .mshr_data_sec_last_o          (mshr_data_sec_last),
      .data_mshr_sec_pop_i           (data_mshr_sec_pop),
      .data_mshr_merge_done_i        (data_mshr_merge_done),
      .data_mshr_merge_err_i         (data_mshr_merge_err),
      .mshr_ingress_inval_valid_o    (mshr_ingress_inval_valid),
      .mshr_ingress_inval_op_o       (mshr_ingress_inval_op),
      .ingress_mshr_inval_ready_i    (ingress_mshr_inval_ready),
      .mshr_mem_req_valid_o          (mshr_mem_req_valid),
      .mshr_mem_req_o                (mshr_mem_req),
      .mem_mshr_req_ready_i          (mem_mshr_req_ready),
      .mem_mshr_req_blocked_i        (mem_mshr_req_blocked),
      .mem_mshr_fill_i               (mem_tagpipe_fill),
      .mem_mshr_fill_idx_i           (mem_mshr_fill_idx),
      .mem_mshr_trk_freed_i          (mem_tagpipe_trk_freed),
      .mem_mshr_trk_freed_line_i     (mem_tagpipe_trk_freed_line),
      .mem_mshr_line_idx_i           (mem_mshr_line_idx),
      .mshr_mem_line_o               (mshr_mem_line)
  );

  kn_mem #(
      .NUM_SETS(NUM_SETS)
  ) u_mem (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .tagpipe_mem_line_t2_i          (tagpipe_mem_line_t2),
      .mem_tagpipe_wb_hit_t2_o        (mem_tagpipe_wb_hit_t2),
      .mem_tagpipe_wb_fwd_t2_o        (mem_tagpipe_wb_fwd_t2),
      .mem_tagpipe_wb_fwd_idx_t2_o    (mem_tagpipe_wb_fwd_idx_t2),
      .mem_tagpipe_trk_hit_t2_o       (mem_tagpipe_trk_hit_t2),
      .mem_tagpipe_wb_free_count_t2_o (mem_tagpipe_wb_free_count_t2),
      .mem_tagpipe_trk_free_count_t2_o(mem_tagpipe_trk_free_count_t2),
      .tagpipe_mem_wr_alloc_t4_i      (tagpipe_mem_wr_alloc_t4),
      .tagpipe_mem_wr_alloc_info_t4_i (tagpipe_mem_wr_alloc_info_t4),
      .mem_tagpipe_wb_idx_t4_o        (mem_tagpipe_wb_idx_t4),
      .mem_tagpipe_trk_idx_t4_o       (mem_tagpipe_trk_idx_t4),
      .tagpipe_mem_fwd_pin_t4_i       (tagpipe_mem_fwd_pin_t4),
      .tagpipe_mem_fwd_pin_idx_t4_i   (tagpipe_mem_fwd_pin_idx_t4),
      .mem_tagpipe_fill_o             (mem_tagpipe_fill),
      .mem_tagpipe_wb_freed_o         (mem_tagpipe_wb_freed),
      .mem_tagpipe_trk_freed_o        (mem_tagpipe_trk_freed),
      .mem_tagpipe_trk_freed_line_o   (mem_tagpipe_trk_freed_line),
      .data_mem_wb_valid_i            (data_mem_wb_valid),
      .data_mem_wb_i                  (data_mem_wb),
      .mem_data_fill_valid_o          (mem_data_fill_valid),
      .mem_data_fill_o                (mem_data_fill),
      .data_mem_fill_ready_i          (data_mem_fill_ready),
      .m_axi_awvalid_o                (m_axi_awvalid_o),
      .m_axi_awready_i                (m_axi_awready_i),
      .m_axi_awid_o                   (m_axi_awid_o),
      .m_axi_awaddr_o                 (m_axi_awaddr_o),
      .m_axi_awlen_o                  (m_axi_awlen_o),
      .m_axi_awsize_o                 (m_axi_awsize_o),
      .m_axi_awburst_o                (m_axi_awburst_o),
      .m_axi_awcache_o                (m_axi_awcache_o),
      .m_axi_awprot_o                 (m_axi_awprot_o),
      .m_axi_wvalid_o                 (m_axi_wvalid_o),
      .m_axi_wready_i                 (m_axi_wready_i),
      .m_axi_wdata_o                  (m_axi_wdata_o),
      .m_axi_wstrb_o                  (m_axi_wstrb_o),
      .m_axi_wlast_o                  (m_axi_wlast_o),
      .m_axi_bvalid_i                 (m_axi_bvalid_i),
      .m_axi_bready_o                 (m_axi_bready_o),
      .m_axi_bid_i                    (m_axi_bid_i),
      .m_axi_bresp_i                  (m_axi_bresp_i),
      .m_axi_arvalid_o                (m_axi_arvalid_o),
      .m_axi_arready_i                (m_axi_arready_i),
      .m_axi_arid_o                   (m_axi_arid_o),
      .m_axi_araddr_o                 (m_axi_araddr_o),
      .m_axi_arlen_o                  (m_axi_arlen_o),
      .m_axi_arsize_o                 (m_axi_arsize_o),
      .m_axi_arburst_o                (m_axi_arburst_o),
      .m_axi_arcache_o                (m_axi_arcache_o),
      .m_axi_arprot_o                 (m_axi_arprot_o),
      .m_axi_rvalid_i                 (m_axi_rvalid_i),
      .m_axi_rready_o                 (m_axi_rready_o),
      .m_axi_rid_i                    (m_axi_rid_i),
      .m_axi_rdata_i                  (m_axi_rdata_i),
      .m_axi_rresp_i                  (m_axi_rresp_i),
      .m_axi_rlast_i                  (m_axi_rlast_i),
      .mem_maint_trk_busy_o           (mem_maint_trk_busy),
      .csr_stat_req_i                 (csr_slice_stat_req_i),
      .csr_stat_req_info_i            (csr_slice_stat_req_info_i),
      .mem_csr_stat_valid_o           (mem_csr_stat_valid),
      .mem_csr_stat_data_o            (mem_csr_stat_data),
      .mem_err_valid_o                (mem_err_valid),
      .mem_err_o                      (mem_err),
      .err_mem_ready_i                (err_ready[2]),
      .mshr_mem_req_valid_i           (mshr_mem_req_valid),
      .mshr_mem_req_i                 (mshr_mem_req),
      .mem_mshr_req_ready_o           (mem_mshr_req_ready),
      .mem_mshr_req_blocked_o         (mem_mshr_req_blocked),
      .mem_mshr_fill_idx_o            (mem_mshr_fill_idx),
      .mem_mshr_line_idx_o            (mem_mshr_line_idx),
      .mshr_mem_line_i                (mshr_mem_line)
  );

  kn_data #(
      .NUM_SETS(NUM_SETS)
  ) u_data (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .tagpipe_data_valid_t5_i      (tagpipe_data_valid_t5),
      .tagpipe_data_op_t5_i         (tagpipe_data_op_t5),
      .tagpipe_data_set_t2_i        (tagpipe_data_set_t2),
      .data_tagpipe_locked_ways_t2_o(data_tagpipe_locked_ways_t2),
      .data_tagpipe_rmw_done_o      (data_tagpipe_rmw_done),
      .data_tagpipe_rmw_done_set_o  (data_tagpipe_rmw_done_set),
      .data_tagpipe_rsp_free_o      (data_tagpipe_rsp_free),
      .data_tagpipe_ack_free_o      (data_tagpipe_ack_free),
      .data_tagpipe_merge_wait_o    (data_tagpipe_merge_wait),
      .data_tagpipe_rsp_freed_o     (data_tagpipe_rsp_freed),
      .tagpipe_data_rsp_reserve_t4_i(tagpipe_data_rsp_reserve_t4),
      .tagpipe_data_ack_reserve_t4_i(tagpipe_data_ack_reserve_t4),
      .tagpipe_data_ack_t4_i        (tagpipe_data_ack_t4),
      .tagpipe_data_ack_info_t4_i   (tagpipe_data_ack_info_t4),
      .data_ingress_wdb_rd_o        (data_ingress_wdb_rd),
      .data_ingress_wdb_rd_idx_o    (data_ingress_wdb_rd_idx),
      .ingress_data_wdb_rd_data_i   (ingress_data_wdb_rd_data),
      .data_ingress_wdb_free_o      (data_ingress_wdb_free),
      .data_ingress_wdb_free_idx_o  (data_ingress_wdb_free_idx),
      .data_ingress_fix_valid_o     (data_ingress_fix_valid),
      .data_ingress_fix_set_o       (data_ingress_fix_set),
      .data_ingress_fix_way_o       (data_ingress_fix_way),
      .ingress_data_fix_ready_i     (ingress_data_fix_ready),
      .data_ingress_bubble_req_o    (data_ingress_bubble_req),
      .mem_data_fill_valid_i        (mem_data_fill_valid),
      .mem_data_fill_i              (mem_data_fill),
      .data_mem_fill_ready_o        (data_mem_fill_ready),
      .data_mshr_merge_start_o      (data_mshr_merge_start),
      .data_mshr_merge_idx_o        (data_mshr_merge_idx),
      .mshr_data_info_i             (mshr_data_info),
      .mshr_data_sec_valid_i        (mshr_data_sec_valid),
      .mshr_data_sec_i              (mshr_data_sec),
      .mshr_data_sec_last_i         (mshr_data_sec_last),
      .data_mshr_sec_pop_o          (data_mshr_sec_pop),
      .data_mshr_merge_done_o       (data_mshr_merge_done),
      .data_mshr_merge_done_idx_o   (data_mshr_merge_done_idx),
      .data_mshr_merge_err_o        (data_mshr_merge_err),
      .data_mem_wb_valid_o          (data_mem_wb_valid),
      .data_mem_wb_o                (data_mem_wb),
      .slice_dist_rdata_valid_o     (slice_dist_rdata_valid_o),
      .slice_dist_rdata_o           (slice_dist_rdata_o),
      .dist_slice_rdata_credit_i    (rdata_credit),
      .slice_dist_ack_valid_o       (slice_dist_ack_valid_o),
      .slice_dist_ack_o             (slice_dist_ack_o),
      .dist_slice_ack_credit_i      (ack_credit),
      .maint_data_pwr_down_i        (maint_data_pwr_down),
      .csr_inject_i                 (csr_slice_inject_i),
      .csr_inject_cfg_i             (csr_slice_inject_cfg_i),
      .data_csr_inject_done_o       (data_csr_inject_done),
      .data_err_valid_o             (data_err_valid),
      .data_err_o                   (data_err),
      .err_data_ready_i             (err_ready[1])
  );

  kn_maint #(
      .NUM_SETS  (NUM_SETS),
      .NUM_SLICES(NUM_SLICES)
  ) u_maint (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .slice_idx_i                  (slice_idx_i),
      .csr_maint_start_i            (csr_slice_maint_start_i),
      .csr_maint_cmd_i              (csr_slice_maint_cmd_i),
      .maint_csr_done_o             (slice_csr_maint_done_o),
      .csr_slice_cfg_i              (csr_slice_cfg_i),
      .maint_csr_way_power_o        (slice_csr_way_power_o),
      .maint_ingress_valid_o        (maint_ingress_valid),
      .maint_ingress_op_o           (maint_ingress_op),
      .ingress_maint_ready_i        (ingress_maint_ready),
      .tagpipe_maint_commit_i       (tagpipe_maint_commit),
      .tagpipe_maint_replay_i       (tagpipe_maint_replay),
      .maint_tagpipe_cmd_o          (maint_tagpipe_cmd),
      .maint_tagpipe_alloc_ways_o   (maint_tagpipe_alloc_ways),
      .maint_tagpipe_pwr_down_o     (maint_tagpipe_pwr_down),
      .maint_tagpipe_way_init_o     (maint_tagpipe_way_init),
      .tagpipe_maint_way_init_done_i(tagpipe_maint_way_init_done),
      .maint_data_pwr_down_o        (maint_data_pwr_down),
      .mem_maint_trk_busy_i         (mem_maint_trk_busy)
  );

  // Register block side
  assign slice_csr_init_done_o = tagpipe_ingress_init_done;
  assign slice_csr_inject_done_o = tagpipe_csr_inject_done || data_csr_inject_done;
  assign slice_csr_stat_valid_o = tagpipe_csr_stat_valid || mem_csr_stat_valid;
  assign slice_csr_stat_data_o = tagpipe_csr_stat_valid ? tagpipe_csr_stat_data : mem_csr_stat_data;

  // Error events, one at a time toward the log
  assign err_valid = {mem_err_valid, data_err_valid, tagpipe_err_valid};

  kn_rr_arb #(
      .N(ErrSources)
  ) u_err_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (err_valid),
      .gnt_o   (err_gnt),
      .accept_i(csr_slice_err_ready_i && (err_valid != '0))
  );

  always_comb begin
    unique case (1'b1)
      err_gnt[1]: err_sel = data_err;
      err_gnt[2]: err_sel = mem_err;
      default:    err_sel = tagpipe_err;
    endcase
  end

  assign err_ready = err_gnt & {ErrSources{csr_slice_err_ready_i}};
  assign slice_csr_err_valid_o = (err_valid != '0);
  assign slice_csr_err_o = err_sel;

endmodule
