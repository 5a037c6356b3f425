// Knighton-LLC, simulation build with behavioral RAM models
rtl/common/kn_pkg.sv
rtl/common/kn_secded_pkg.sv
rtl/common/kn_fifo.sv
rtl/common/kn_inject_arm.sv
rtl/common/kn_rr_arb.sv
rtl/common/kn_credit_cnt.sv
rtl/common/kn_secded_enc.sv
rtl/common/kn_secded_dec.sv
rtl/common/kn_reset_sync.sv
rtl/common/kn_clk_gate.sv
rtl/common/kn_ram_1rw.sv
rtl/common/kn_ram_1r1w.sv
rtl/dist/kn_dist_pkg.sv
rtl/dist/kn_dist_rsp.sv
rtl/dist/kn_rob.sv
rtl/dist/kn_wr_tracker.sv
rtl/dist/kn_dist_rd_split.sv
rtl/dist/kn_dist_wr_split.sv
rtl/dist/kn_dist_port.sv
rtl/dist/kn_dist.sv
rtl/slice/kn_tagpipe_pkg.sv
rtl/slice/kn_tag_ram.sv
rtl/slice/kn_repl.sv
rtl/slice/kn_stash.sv
rtl/slice/kn_atomic.sv
rtl/slice/kn_replay_q.sv
rtl/slice/kn_tp_array.sv
rtl/slice/kn_tp_prep.sv
rtl/slice/kn_tp_correct.sv
rtl/slice/kn_tp_decide.sv
rtl/slice/kn_tp_commit.sv
rtl/slice/kn_tp_errors.sv
rtl/slice/kn_tagpipe.sv
rtl/slice/kn_mshr_pkg.sv
rtl/slice/kn_mshr_cam.sv
rtl/slice/kn_mshr_issue.sv
rtl/slice/kn_mshr_list.sv
rtl/slice/kn_mshr.sv
rtl/slice/kn_mem_stat.sv
rtl/slice/kn_mem_wb.sv
rtl/slice/kn_mem_trk.sv
rtl/slice/kn_mem.sv
rtl/slice/kn_data_pkg.sv
rtl/slice/kn_ingress_port.sv
rtl/slice/kn_wdb.sv
rtl/slice/kn_regulator.sv
rtl/slice/kn_ingress.sv
rtl/slice/kn_amo_alu.sv
rtl/slice/kn_data_row_enc.sv
rtl/slice/kn_data_row_dec.sv
rtl/slice/kn_data_bank.sv
rtl/slice/kn_rsp_fifo.sv
rtl/slice/kn_fill_merge.sv
rtl/slice/kn_data_issue.sv
rtl/slice/kn_data_port.sv
rtl/slice/kn_data_read.sv
rtl/slice/kn_data_rsp.sv
rtl/slice/kn_data.sv
rtl/slice/kn_maint.sv
rtl/csr/kn_csr_pkg.sv
rtl/csr/kn_csr_err_log.sv
rtl/csr/kn_csr_apb.sv
rtl/csr/kn_csr_regs.sv
rtl/csr/kn_csr_part.sv
rtl/csr/kn_csr.sv
rtl/slice/kn_slice.sv
rtl/top/kn_top.sv
