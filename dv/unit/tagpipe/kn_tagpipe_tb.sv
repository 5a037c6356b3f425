// Tag-pipeline unit testbench top: the pipe and its commit taps
module kn_tagpipe_tb
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = 16,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ingress: pick in cycle P, T1 in P+1
    input  logic                        ingress_tagpipe_valid_i,
    input  kn_pipe_op_t                 ingress_tagpipe_op_i,
    output logic                        tagpipe_ingress_init_done_o,
    output logic                        tagpipe_ingress_admit_o,
    output logic                        tagpipe_ingress_replay_valid_o,
    output kn_pipe_op_t                 tagpipe_ingress_replay_op_o,
    input  logic                        ingress_tagpipe_replay_pop_i,
    output logic                        tagpipe_ingress_wdb_free_o,
    output logic        [ KN_WDB_W-1:0] tagpipe_ingress_wdb_free_idx_o,
    output logic                        tagpipe_ingress_miss_alloc_o,
    output logic        [KN_PART_W-1:0] tagpipe_ingress_miss_part_o,

    // MSHR lookup in T2 (state at the start of the cycle)
    output logic           [KN_LINE_W-1:0] tagpipe_mshr_line_t2_o,
    input  logic                           mshr_tagpipe_hit_t2_i,
    input  logic           [KN_MSHR_W-1:0] mshr_tagpipe_idx_t2_i,
    input  logic                           mshr_tagpipe_no_alloc_t2_i,
    input  logic                           mshr_tagpipe_wr_reserved_t2_i,
    input  logic                           mshr_tagpipe_merging_t2_i,
    input  logic                           mshr_tagpipe_sec_full_t2_i,
    input  logic           [   KN_SEC_W:0] mshr_tagpipe_sec_count_t2_i,
    input  logic           [  KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2_i,
    output logic           [  KN_WAYS-1:0] tagpipe_mshr_repair_ways_t2_o,
    input  logic                           mshr_tagpipe_repair_t2_i,
    input  kn_mshr_alloc_t                 mshr_tagpipe_repair_info_t2_i,
    input  logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t2_i,

    // MSHR commit in T4
    output logic                           tagpipe_mshr_alloc_t4_o,
    output kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_o,
    output logic                           tagpipe_mshr_append_t4_o,
    output logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_o,
    output kn_sec_t                        tagpipe_mshr_sec_t4_o,
    input  logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_i,
    output logic                           tagpipe_mshr_repair_done_t4_o,
    output logic                           tagpipe_mshr_inval_done_t4_o,
    output logic           [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_o,

    // Write-back and write-tracking lookup in T2
    output logic [KN_LINE_W-1:0] tagpipe_mem_line_t2_o,
    input  logic                 mem_tagpipe_wb_hit_t2_i,
    input  logic                 mem_tagpipe_wb_fwd_t2_i,
    input  logic [  KN_WB_W-1:0] mem_tagpipe_wb_fwd_idx_t2_i,
    input  logic                 mem_tagpipe_trk_hit_t2_i,
    input  logic [    KN_WB_W:0] mem_tagpipe_wb_free_count_t2_i,
    input  logic [  KN_MTRK_W:0] mem_tagpipe_trk_free_count_t2_i,

    // Memory write allocation and forwarding pin in T4
    output logic                             tagpipe_mem_wr_alloc_t4_o,
    output kn_mem_wr_alloc_t                 tagpipe_mem_wr_alloc_info_t4_o,
    input  logic             [  KN_WB_W-1:0] mem_tagpipe_wb_idx_t4_i,
    input  logic             [KN_MTRK_W-1:0] mem_tagpipe_trk_idx_t4_i,
    output logic                             tagpipe_mem_fwd_pin_t4_o,
    output logic             [  KN_WB_W-1:0] tagpipe_mem_fwd_pin_idx_t4_o,

    // RMW row locks in T2
    output logic [  SET_W-1:0] tagpipe_data_set_t2_o,
    input  logic [KN_WAYS-1:0] data_tagpipe_locked_ways_t2_i,

    // Response FIFO reservation and acknowledgements in T4
    input  logic        [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_rsp_free_i,
    input  logic        [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_ack_free_i,
    input  logic                                      data_tagpipe_merge_wait_i,
    output logic                                      tagpipe_data_rsp_reserve_t4_o,
    output logic                                      tagpipe_data_ack_reserve_t4_o,
    output logic                                      tagpipe_data_ack_t4_o,
    output kn_rsp_ack_t                               tagpipe_data_ack_info_t4_o,

    // Issue to the data banks in T5
    output logic        tagpipe_data_valid_t5_o,
    output kn_data_op_t tagpipe_data_op_t5_o,

    // Replay wake events
    input logic                 mshr_tagpipe_retire_i,
    input logic [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_i,
    input logic [KN_LINE_W-1:0] mshr_tagpipe_retire_line_i,
    input logic                 data_tagpipe_merge_done_i,
    input logic [KN_MSHR_W-1:0] data_tagpipe_merge_done_idx_i,
    input logic                 data_tagpipe_merge_err_i,
    input logic                 mem_tagpipe_fill_i,
    input logic                 mem_tagpipe_fill_err_i,
    input logic                 mem_tagpipe_wb_freed_i,
    input logic                 mem_tagpipe_trk_freed_i,
    input logic [KN_LINE_W-1:0] mem_tagpipe_trk_freed_line_i,
    input logic                 data_tagpipe_rmw_done_i,
    input logic [    SET_W-1:0] data_tagpipe_rmw_done_set_i,
    input logic                 data_tagpipe_rsp_freed_i,

    // Maintenance: commit of its operations, way power and tag init
    output logic               tagpipe_maint_commit_o,
    output logic               tagpipe_maint_replay_o,
    input  logic [KN_WAYS-1:0] maint_tagpipe_alloc_ways_i,
    input  logic [KN_WAYS-1:0] maint_tagpipe_pwr_down_i,
    input  logic [KN_WAYS-1:0] maint_tagpipe_way_init_i,
    output logic [KN_WAYS-1:0] tagpipe_maint_way_init_done_o,

    // Configuration, injection, monitors and errors
    input  logic                         csr_part_wr_i,
    input  logic         [KN_PART_W-1:0] csr_part_wr_idx_i,
    input  kn_part_cfg_t                 csr_part_wr_cfg_i,
    input  logic                         csr_inject_i,
    input  kn_inject_t                   csr_inject_cfg_i,
    output logic                         tagpipe_csr_inject_done_o,
    input  logic                         csr_stat_req_i,
    input  kn_stat_req_t                 csr_stat_req_info_i,
    output logic                         tagpipe_csr_stat_valid_o,
    output logic         [         63:0] tagpipe_csr_stat_data_o,
    output logic                         tagpipe_err_valid_o,
    output kn_err_t                      tagpipe_err_o,
    input  logic                         err_tagpipe_ready_i,

    // Commit taps
    output logic                        dbg_t2_valid_o,
    output logic                        dbg_t4_valid_o,
    output logic                        dbg_t4_commit_o,
    output logic                        dbg_t4_replay_o,
    output logic        [          3:0] dbg_t4_cause_o,
    output kn_pipe_op_t                 dbg_t4_op_o,
    output logic        [ KN_WAY_W-1:0] dbg_t4_way_o,
    output logic                        dbg_t4_data_valid_o,
    output logic        [          3:0] dbg_t4_dop_o,
    output logic                        dbg_t4_victim_o,
    output logic                        dbg_t4_count_hit_o,
    output logic                        dbg_t4_count_miss_o,
    output logic        [  KN_WAYS-1:0] dbg_t4_tag_we_o,
    output logic                        dbg_t4_stash_inc_o,
    output logic        [KN_PART_W-1:0] dbg_t4_stash_inc_part_o,
    output logic        [QueueCntW-1:0] dbg_queue_free_o,

    // Stash occupancy of every partition
    output logic [KN_PARTS-1:0][KN_QUOTA_W-1:0] dbg_stash_occ_o
);

  localparam int unsigned QueueCntW = $clog2(KN_REPLAY_DEPTH + 1);

  kn_tagpipe #(
      .NUM_SETS(NUM_SETS)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ingress_tagpipe_valid_i(ingress_tagpipe_valid_i),
      .ingress_tagpipe_op_i(ingress_tagpipe_op_i),
      .tagpipe_ingress_init_done_o(tagpipe_ingress_init_done_o),
      .tagpipe_ingress_admit_o(tagpipe_ingress_admit_o),
      .tagpipe_ingress_replay_valid_o(tagpipe_ingress_replay_valid_o),
      .tagpipe_ingress_replay_op_o(tagpipe_ingress_replay_op_o),
      .ingress_tagpipe_replay_pop_i(ingress_tagpipe_replay_pop_i),
      .tagpipe_ingress_wdb_free_o(tagpipe_ingress_wdb_free_o),
      .tagpipe_ingress_wdb_free_idx_o(tagpipe_ingress_wdb_free_idx_o),
      .tagpipe_ingress_miss_alloc_o(tagpipe_ingress_miss_alloc_o),
      .tagpipe_ingress_miss_part_o(tagpipe_ingress_miss_part_o),
      .tagpipe_mshr_line_t2_o(tagpipe_mshr_line_t2_o),
      .mshr_tagpipe_hit_t2_i(mshr_tagpipe_hit_t2_i),
      .mshr_tagpipe_idx_t2_i(mshr_tagpipe_idx_t2_i),
      .mshr_tagpipe_no_alloc_t2_i(mshr_tagpipe_no_alloc_t2_i),
      .mshr_tagpipe_wr_reserved_t2_i(mshr_tagpipe_wr_reserved_t2_i),
      .mshr_tagpipe_merging_t2_i(mshr_tagpipe_merging_t2_i),
      .mshr_tagpipe_sec_full_t2_i(mshr_tagpipe_sec_full_t2_i),
      .mshr_tagpipe_sec_count_t2_i(mshr_tagpipe_sec_count_t2_i),
      .mshr_tagpipe_pending_ways_t2_i(mshr_tagpipe_pending_ways_t2_i),
      .tagpipe_mshr_repair_ways_t2_o(tagpipe_mshr_repair_ways_t2_o),
      .mshr_tagpipe_repair_t2_i(mshr_tagpipe_repair_t2_i),
      .mshr_tagpipe_repair_info_t2_i(mshr_tagpipe_repair_info_t2_i),
      .mshr_tagpipe_free_count_t2_i(mshr_tagpipe_free_count_t2_i),
      .tagpipe_mshr_alloc_t4_o(tagpipe_mshr_alloc_t4_o),
      .tagpipe_mshr_alloc_info_t4_o(tagpipe_mshr_alloc_info_t4_o),
      .tagpipe_mshr_append_t4_o(tagpipe_mshr_append_t4_o),
      .tagpipe_mshr_append_idx_t4_o(tagpipe_mshr_append_idx_t4_o),
      .tagpipe_mshr_sec_t4_o(tagpipe_mshr_sec_t4_o),
      .mshr_tagpipe_alloc_idx_t4_i(mshr_tagpipe_alloc_idx_t4_i),
      .tagpipe_mshr_repair_done_t4_o(tagpipe_mshr_repair_done_t4_o),
      .tagpipe_mshr_inval_done_t4_o(tagpipe_mshr_inval_done_t4_o),
      .tagpipe_mshr_inval_idx_t4_o(tagpipe_mshr_inval_idx_t4_o),
      .tagpipe_mem_line_t2_o(tagpipe_mem_line_t2_o),
      .mem_tagpipe_wb_hit_t2_i(mem_tagpipe_wb_hit_t2_i),
      .mem_tagpipe_wb_fwd_t2_i(mem_tagpipe_wb_fwd_t2_i),
      .mem_tagpipe_wb_fwd_idx_t2_i(mem_tagpipe_wb_fwd_idx_t2_i),
      .mem_tagpipe_trk_hit_t2_i(mem_tagpipe_trk_hit_t2_i),
      .mem_tagpipe_wb_free_count_t2_i(mem_tagpipe_wb_free_count_t2_i),
      .mem_tagpipe_trk_free_count_t2_i(mem_tagpipe_trk_free_count_t2_i),
      .tagpipe_mem_wr_alloc_t4_o(tagpipe_mem_wr_alloc_t4_o),
      .tagpipe_mem_wr_alloc_info_t4_o(tagpipe_mem_wr_alloc_info_t4_o),
      .mem_tagpipe_wb_idx_t4_i(mem_tagpipe_wb_idx_t4_i),
      .mem_tagpipe_trk_idx_t4_i(mem_tagpipe_trk_idx_t4_i),
      .tagpipe_mem_fwd_pin_t4_o(tagpipe_mem_fwd_pin_t4_o),
      .tagpipe_mem_fwd_pin_idx_t4_o(tagpipe_mem_fwd_pin_idx_t4_o),
      .tagpipe_data_set_t2_o(tagpipe_data_set_t2_o),
      .data_tagpipe_locked_ways_t2_i(data_tagpipe_locked_ways_t2_i),
      .data_tagpipe_rsp_free_i(data_tagpipe_rsp_free_i),
      .data_tagpipe_ack_free_i(data_tagpipe_ack_free_i),
      .data_tagpipe_merge_wait_i(data_tagpipe_merge_wait_i),
      .tagpipe_data_rsp_reserve_t4_o(tagpipe_data_rsp_reserve_t4_o),
      .tagpipe_data_ack_reserve_t4_o(tagpipe_data_ack_reserve_t4_o),
      .tagpipe_data_ack_t4_o(tagpipe_data_ack_t4_o),
      .tagpipe_data_ack_info_t4_o(tagpipe_data_ack_info_t4_o),
      .tagpipe_data_valid_t5_o(tagpipe_data_valid_t5_o),
      .tagpipe_data_op_t5_o(tagpipe_data_op_t5_o),
      .mshr_tagpipe_retire_i(mshr_tagpipe_retire_i),
      .mshr_tagpipe_retire_idx_i(mshr_tagpipe_retire_idx_i),
      .mshr_tagpipe_retire_line_i(mshr_tagpipe_retire_line_i),
      .data_tagpipe_merge_done_i(data_tagpipe_merge_done_i),
      .data_tagpipe_merge_done_idx_i(data_tagpipe_merge_done_idx_i),
      .data_tagpipe_merge_err_i(data_tagpipe_merge_err_i),
      .mem_tagpipe_fill_i(mem_tagpipe_fill_i),
      .mem_tagpipe_fill_err_i(mem_tagpipe_fill_err_i),
      .mem_tagpipe_wb_freed_i(mem_tagpipe_wb_freed_i),
      .mem_tagpipe_trk_freed_i(mem_tagpipe_trk_freed_i),
      .mem_tagpipe_trk_freed_line_i(mem_tagpipe_trk_freed_line_i),
      .data_tagpipe_rmw_done_i(data_tagpipe_rmw_done_i),
      .data_tagpipe_rmw_done_set_i(data_tagpipe_rmw_done_set_i),
      .data_tagpipe_rsp_freed_i(data_tagpipe_rsp_freed_i),
      .tagpipe_maint_commit_o(tagpipe_maint_commit_o),
      .tagpipe_maint_replay_o(tagpipe_maint_replay_o),
      .maint_tagpipe_cmd_i('{op: KN_MOP_CLEAN, scope: KN_MSCOPE_ALL, part: '0, base: '0, lines: '0}),
      .maint_tagpipe_alloc_ways_i(maint_tagpipe_alloc_ways_i),
      .maint_tagpipe_pwr_down_i(maint_tagpipe_pwr_down_i),
      .maint_tagpipe_way_init_i(maint_tagpipe_way_init_i),
      .tagpipe_maint_way_init_done_o(tagpipe_maint_way_init_done_o),
      .csr_part_wr_i(csr_part_wr_i),
      .csr_part_wr_idx_i(csr_part_wr_idx_i),
      .csr_part_wr_cfg_i(csr_part_wr_cfg_i),
      .csr_inject_i(csr_inject_i),
      .csr_inject_cfg_i(csr_inject_cfg_i),
      .tagpipe_csr_inject_done_o(tagpipe_csr_inject_done_o),
      .csr_stat_req_i(csr_stat_req_i),
      .csr_stat_req_info_i(csr_stat_req_info_i),
      .tagpipe_csr_stat_valid_o(tagpipe_csr_stat_valid_o),
      .tagpipe_csr_stat_data_o(tagpipe_csr_stat_data_o),
      .tagpipe_err_valid_o(tagpipe_err_valid_o),
      .tagpipe_err_o(tagpipe_err_o),
      .err_tagpipe_ready_i(err_tagpipe_ready_i)
  );

  assign dbg_t2_valid_o = u_dut.t2_valid_q;
  assign dbg_t4_valid_o = u_dut.dec_t4_q.valid;
  assign dbg_t4_commit_o = u_dut.dec_t4_q.commit;
  assign dbg_t4_replay_o = u_dut.dec_t4_q.replay;
  assign dbg_t4_cause_o = u_dut.dec_t4_q.cause;
  assign dbg_t4_op_o = u_dut.t4_op_q;
  assign dbg_t4_way_o = u_dut.dec_t4_q.way;
  assign dbg_t4_data_valid_o = u_dut.dec_t4_q.data_valid;
  assign dbg_t4_dop_o = u_dut.dec_t4_q.dop;
  assign dbg_t4_victim_o = u_dut.dec_t4_q.victim;
  assign dbg_t4_count_hit_o = u_dut.dec_t4_q.count_hit;
  assign dbg_t4_count_miss_o = u_dut.dec_t4_q.count_miss;
  assign dbg_t4_tag_we_o = u_dut.dec_t4_q.tag_we;
  assign dbg_t4_stash_inc_o = u_dut.dec_t4_q.stash_inc;
  assign dbg_t4_stash_inc_part_o = u_dut.dec_t4_q.stash_inc_part;
  assign dbg_queue_free_o = u_dut.queue_free;
  assign dbg_stash_occ_o = u_dut.u_repl.stash_occ_q;

endmodule
