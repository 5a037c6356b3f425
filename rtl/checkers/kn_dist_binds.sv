// Checker binds of the distribution unit
bind kn_dist kn_dist_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_SLICES(NUM_SLICES)
) u_kn_dist_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .init_done_i          (init_done_i),
    .s_axi_awvalid_i      (s_axi_awvalid_i),
    .s_axi_awready_o      (s_axi_awready_o),
    .s_axi_awid_i         (s_axi_awid_i),
    .s_axi_awaddr_i       (s_axi_awaddr_i),
    .s_axi_awlen_i        (s_axi_awlen_i),
    .s_axi_awsize_i       (s_axi_awsize_i),
    .s_axi_awburst_i      (s_axi_awburst_i),
    .s_axi_awlock_i       (s_axi_awlock_i),
    .s_axi_awuser_i       (s_axi_awuser_i),
    .s_axi_wvalid_i       (s_axi_wvalid_i),
    .s_axi_wready_o       (s_axi_wready_o),
    .s_axi_wdata_i        (s_axi_wdata_i),
    .s_axi_wstrb_i        (s_axi_wstrb_i),
    .s_axi_wlast_i        (s_axi_wlast_i),
    .s_axi_bvalid_o       (s_axi_bvalid_o),
    .s_axi_bready_i       (s_axi_bready_i),
    .s_axi_bid_o          (s_axi_bid_o),
    .s_axi_bresp_o        (s_axi_bresp_o),
    .s_axi_buser_o        (s_axi_buser_o),
    .s_axi_arvalid_i      (s_axi_arvalid_i),
    .s_axi_arready_o      (s_axi_arready_o),
    .s_axi_arid_i         (s_axi_arid_i),
    .s_axi_araddr_i       (s_axi_araddr_i),
    .s_axi_arlen_i        (s_axi_arlen_i),
    .s_axi_arsize_i       (s_axi_arsize_i),
    .s_axi_arburst_i      (s_axi_arburst_i),
    .s_axi_arlock_i       (s_axi_arlock_i),
    .s_axi_aruser_i       (s_axi_aruser_i),
    .s_axi_rvalid_o       (s_axi_rvalid_o),
    .s_axi_rready_i       (s_axi_rready_i),
    .s_axi_rid_o          (s_axi_rid_o),
    .s_axi_rdata_o        (s_axi_rdata_o),
    .s_axi_rresp_o        (s_axi_rresp_o),
    .s_axi_rlast_o        (s_axi_rlast_o),
    .dist_slice_rd_valid_o(dist_slice_rd_valid_o),
    .dist_slice_wr_valid_o(dist_slice_wr_valid_o)
);

bind kn_rob kn_rob_chk #(
    .DEPTH(DEPTH),
    .ID_W (ID_W)
) u_kn_rob_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .create         (create),
    .alloc_slot     (alloc_slot),
    .alloc_valid    (split_rob_alloc_valid_i),
    .alloc_id       (split_rob_alloc_id_i),
    .start          (start),
    .start_arb      (start_arb),
    .start_slot     (start_slot),
    .eligible       (eligible),
    .start_gnt      (start_gnt),
    .bypass_ok      (bypass_ok),
    .start_bypass   (start_bypass),
    .cur_valid_q    (cur_valid_q),
    .buf_rob_valid_i(buf_rob_valid_i),
    .buf_rob_slot_i (buf_rob_slot_i),
    .free_q         (free_q),
    .present_q      (present_q),
    .head_q         (head_q),
    .fin_free       (fin_free),
    .rsv_count_q    (rsv_count_q),
    .rob_r_valid_o  (rob_r_valid_o),
    .rob_r_ready_i  (rob_r_ready_i),
    .rob_r_id_o     (rob_r_id_o),
    .rob_r_resp_o   (rob_r_resp_o),
    .rob_r_last_o   (rob_r_last_o)
);

bind kn_wr_tracker kn_wr_tracker_chk #(
    .DEPTH(DEPTH),
    .ID_W (ID_W)
) u_kn_wr_tracker_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .split_trk_alloc_valid_i(split_trk_alloc_valid_i),
    .split_trk_alloc_id_i   (split_trk_alloc_id_i),
    .free_idx               (free_idx),
    .split_trk_wdone_valid_i(split_trk_wdone_valid_i),
    .split_trk_wdone_idx_i  (split_trk_wdone_idx_i),
    .buf_trk_valid_i        (buf_trk_valid_i),
    .buf_trk_idx_i          (buf_trk_idx_i),
    .start                  (start),
    .start_idx              (start_idx),
    .used_q                 (used_q),
    .wdone_q                (wdone_q),
    .pending_q              (pending_q),
    .id_q                   (id_q),
    .trk_b_valid_o          (trk_b_valid_o),
    .trk_b_ready_i          (trk_b_ready_i),
    .trk_b_id_o             (trk_b_id_o),
    .trk_b_resp_o           (trk_b_resp_o),
    .trk_b_user_o           (trk_b_user_o)
);

bind kn_dist_rsp kn_dist_rsp_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_SLICES(NUM_SLICES),
    .DEPTH     (DEPTH),
    .PORT_W    (kn_pkg::KN_PORT_W)
) u_kn_dist_rsp_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .slice_rsp_valid_i (slice_rsp_valid_i),
    .slice_rsp_port_i  (slice_rsp_port_i),
    .rsp_slice_credit_o(rsp_slice_credit_o),
    .arrive            (arrive),
    .req               (req),
    .gnt               (gnt),
    .push              (push),
    .pop               (pop),
    .take_bypass       (take_bypass),
    .count_q           (count_q),
    .rsp_port_valid_o  (rsp_port_valid_o)
);
