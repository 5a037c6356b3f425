// Checker binds of the shared primitives.
bind kn_fifo kn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_kn_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .data_o (data_o),
    .empty_o(empty_o),
    .count_o(count_o)
);

bind kn_credit_cnt kn_credit_chk #(
    .DEPTH(DEPTH)
) u_kn_credit_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .take_i  (take_i),
    .return_i(return_i),
    .avail_o (avail_o),
    .count_o (count_o)
);

bind kn_rr_arb kn_rr_arb_chk #(
    .N(N)
) u_kn_rr_arb_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .gnt_o   (gnt_o),
    .accept_i(accept_i)
);
