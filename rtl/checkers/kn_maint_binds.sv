// Checker binds of the maintenance unit.
bind kn_maint kn_maint_chk u_kn_maint_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .csr_maint_start_i         (csr_maint_start_i),
    .maint_csr_done_o          (maint_csr_done_o),
    .maint_ingress_valid_o     (maint_ingress_valid_o),
    .maint_ingress_op_o        (maint_ingress_op_o),
    .ingress_maint_ready_i     (ingress_maint_ready_i),
    .tagpipe_maint_commit_i    (tagpipe_maint_commit_i),
    .tagpipe_maint_replay_i    (tagpipe_maint_replay_i),
    .maint_tagpipe_alloc_ways_o(maint_tagpipe_alloc_ways_o),
    .maint_tagpipe_pwr_down_o  (maint_tagpipe_pwr_down_o),
    .maint_tagpipe_way_init_o  (maint_tagpipe_way_init_o),
    .maint_csr_way_power_o     (maint_csr_way_power_o),
    .drain_done                (drain_done),
    .walk_complete             (walk_complete),
    .walker_want               (walker_want)
);
