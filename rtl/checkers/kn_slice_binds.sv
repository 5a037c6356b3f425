// Checker bind of the slice-level invalidation path.
bind kn_slice kn_slice_chk u_kn_slice_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .mshr_ingress_inval_valid  (mshr_ingress_inval_valid),
    .mshr_ingress_inval_op     (mshr_ingress_inval_op),
    .ingress_mshr_inval_ready  (ingress_mshr_inval_ready),
    .tagpipe_mshr_inval_done_t4(tagpipe_mshr_inval_done_t4),
    .tagpipe_mshr_inval_idx_t4 (tagpipe_mshr_inval_idx_t4)
);
