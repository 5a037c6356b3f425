// Checker binds of the register block.
bind kn_csr kn_csr_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_kn_csr_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .apb_psel_i             (apb_psel_i),
    .apb_penable_i          (apb_penable_i),
    .apb_paddr_i            (apb_paddr_i),
    .apb_pwrite_i           (apb_pwrite_i),
    .apb_pwdata_i           (apb_pwdata_i),
    .apb_pstrb_i            (apb_pstrb_i),
    .apb_pready_o           (apb_pready_o),
    .apb_pslverr_o          (apb_pslverr_o),
    .irq_o                  (irq_o),
    .init_done              (init_done),
    .maint_busy             (maint_busy),
    .csr_slice_part_wr_o    (csr_slice_part_wr_o),
    .csr_slice_part_wr_reg_o(csr_slice_part_wr_reg_o),
    .csr_slice_maint_start_o(csr_slice_maint_start_o),
    .csr_slice_inject_o     (csr_slice_inject_o),
    .csr_slice_stat_req_o   (csr_slice_stat_req_o),
    .slice_csr_stat_valid_i (slice_csr_stat_valid_i),
    .slice_csr_err_valid_i  (slice_csr_err_valid_i),
    .csr_slice_err_ready_o  (csr_slice_err_ready_o)
);

bind kn_csr_regs kn_csr_regs_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_kn_csr_regs_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .irq_o                 (irq_o),
    .irq_status_q          (irq_status_q),
    .irq_enable_q          (irq_enable_q),
    .inject_withdraw_i     (inject_withdraw_i),
    .csr_slice_inject_o    (csr_slice_inject_o),
    .csr_slice_inject_cfg_o(csr_slice_inject_cfg_o)
);
