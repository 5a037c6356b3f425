// Checker binds of the tag pipeline
bind kn_tagpipe kn_tagpipe_chk #(
    .NUM_SETS(NUM_SETS)
) u_kn_tagpipe_chk (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .init_q                        (init_q),
    .tag_we                        (tag_we),
    .tag_wset                      (tag_wset),
    .tag_wentry                    (tag_wentry),
    .dec_t4_q                      (dec_t4_q),
    .t4_op_q                       (t4_op_q),
    .t3_valid_q                    (t3_valid_q),
    .part_row_t3_q                 (part_row_t3_q),
    .occ_q                         (u_repl.occ_q),
    .queue_valid_q                 (u_replay_q.valid_q),
    .queue_entry_q                 (u_replay_q.entry_q),
    .queue_older_q                 (u_replay_q.older_q),
    .queue_select                  (u_replay_q.select),
    .queue_flight_t4               (u_replay_q.flight_valid_q[3]),
    .queue_flight_slot_t4          (u_replay_q.flight_slot_q[3]),
    .queue_free                    (queue_free),
    .ingress_tagpipe_valid_i       (ingress_tagpipe_valid_i),
    .ingress_tagpipe_op_i          (ingress_tagpipe_op_i),
    .ingress_tagpipe_replay_pop_i  (ingress_tagpipe_replay_pop_i),
    .tagpipe_ingress_admit_o       (tagpipe_ingress_admit_o),
    .tagpipe_ingress_replay_valid_o(tagpipe_ingress_replay_valid_o),
    .tagpipe_ingress_replay_op_o   (tagpipe_ingress_replay_op_o)
);

bind kn_repl kn_repl_chk u_kn_repl_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .entry_t3_i          (entry_t3_i),
    .part_t3_i           (part_t3_i),
    .way_mask_t3_i       (way_mask_t3_i),
    .alloc_ways_i        (alloc_ways_i),
    .pwr_down_i          (pwr_down_i),
    .pending_t3_i        (pending_t3_i),
    .at_quota_t3_i       (at_quota_t3_i),
    .alloc_t3_o          (alloc_t3_o),
    .evict_t3_o          (evict_t3_o),
    .way_t3_o            (way_t3_o),
    .occ_dec0_t4_i       (occ_dec0_t4_i),
    .occ_dec0_part_t4_i  (occ_dec0_part_t4_i),
    .stash_dec0_t4_i     (stash_dec0_t4_i),
    .stash_dec0_part_t4_i(stash_dec0_part_t4_i),
    .occ_q               (occ_q),
    .stash_occ_q         (stash_occ_q)
);
