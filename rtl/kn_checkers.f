// Bound checkers and their binds for the whole block
+incdir+rtl/common
rtl/checkers/kn_chk_reset.sv
rtl/checkers/kn_valid_ready_chk.sv
rtl/checkers/kn_fifo_chk.sv
rtl/checkers/kn_credit_chk.sv
rtl/checkers/kn_rr_arb_chk.sv
rtl/checkers/kn_common_binds.sv
rtl/checkers/kn_rob_chk.sv
rtl/checkers/kn_wr_tracker_chk.sv
rtl/checkers/kn_dist_chk.sv
rtl/checkers/kn_dist_rsp_chk.sv
rtl/checkers/kn_dist_binds.sv
rtl/checkers/kn_tagpipe_chk.sv
rtl/checkers/kn_tp_array_chk.sv
rtl/checkers/kn_repl_chk.sv
rtl/checkers/kn_replay_q_chk.sv
rtl/checkers/kn_replay_q_binds.sv
rtl/checkers/kn_tagpipe_binds.sv
rtl/checkers/kn_mshr_chk.sv
rtl/checkers/kn_mem_chk.sv
rtl/checkers/kn_mem_trk_chk.sv
rtl/checkers/kn_mshr_mem_binds.sv
rtl/checkers/kn_ingress_chk.sv
rtl/checkers/kn_data_chk.sv
rtl/checkers/kn_ingress_data_binds.sv
rtl/checkers/kn_fill_merge_chk.sv
rtl/checkers/kn_fill_merge_binds.sv
rtl/checkers/kn_maint_chk.sv
rtl/checkers/kn_maint_binds.sv
rtl/checkers/kn_csr_chk.sv
rtl/checkers/kn_csr_regs_chk.sv
rtl/checkers/kn_csr_binds.sv
rtl/checkers/kn_slice_chk.sv
rtl/checkers/kn_slice_binds.sv
