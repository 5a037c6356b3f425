// Miss status holding registers: line CAM, entry states with memory issue
// and fill-error invalidation, and secondary lists.
//
// An entry is allocated in T4 at the lowest free index and retires after its
// fill merge, or after the invalidation that follows a failed fill has
// committed. kn_mshr_cam holds the records and everything that searches
// them, kn_mshr_issue the entry states and the requests sent out by index,
// and kn_mshr_list the secondary lists and their walk. Each part is laid out
// as a block of its own, so every signal between them leaves or lands at a
// flop.
module kn_mshr
  import kn_pkg::*;
  import kn_mshr_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned NUM_ENTRIES = KN_MSHRS,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag-pipe lookup in T2, with the set of that lookup a cycle early
    input  logic           [    SET_W-1:0] tagpipe_mshr_set_t1_i,
    input  logic           [KN_LINE_W-1:0] tagpipe_mshr_line_t2_i,
    output logic                           mshr_tagpipe_hit_t2_o,
    output logic           [KN_MSHR_W-1:0] mshr_tagpipe_idx_t2_o,
    output logic                           mshr_tagpipe_no_alloc_t2_o,
    output logic                           mshr_tagpipe_wr_reserved_t2_o,
    output logic                           mshr_tagpipe_merging_t2_o,
    output logic                           mshr_tagpipe_sec_full_t2_o,
    output logic           [   KN_SEC_W:0] mshr_tagpipe_sec_count_t2_o,
    output logic           [  KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2_o,
    input  logic           [  KN_WAYS-1:0] tagpipe_mshr_repair_ways_t2_i,
    output logic                           mshr_tagpipe_repair_t2_o,
    output kn_mshr_alloc_t                 mshr_tagpipe_repair_info_t2_o,
    output logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t2_o,
    output logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t3_o,

    // Tag-pipe commit in T4
    input  logic                           tagpipe_mshr_alloc_t4_i,
    input  kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_i,
    input  logic                           tagpipe_mshr_append_t4_i,
    input  logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_i,
    input  kn_sec_t                        tagpipe_mshr_sec_t4_i,
    output logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_o,
    input  logic                           tagpipe_mshr_repair_done_t4_i,
    input  logic                           tagpipe_mshr_inval_done_t4_i,
    input  logic           [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_i,

    // Retirement event
    output logic                 mshr_tagpipe_retire_o,
    output logic [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_o,
    output logic [KN_LINE_W-1:0] mshr_tagpipe_retire_line_o,

    // Fill merge in kn_data
    input  logic                          data_mshr_merge_start_i,
    input  logic          [KN_MSHR_W-1:0] data_mshr_merge_idx_i,
    output kn_mshr_info_t                 mshr_data_info_o,
    output logic                          mshr_data_sec_valid_o,
    output kn_sec_t                       mshr_data_sec_o,
    output logic                          mshr_data_sec_last_o,
    input  logic                          data_mshr_sec_pop_i,
    input  logic                          data_mshr_merge_done_i,
    input  logic                          data_mshr_merge_err_i,

    // Fill-error invalidation toward ingress
    output logic        mshr_ingress_inval_valid_o,
    output kn_pipe_op_t mshr_ingress_inval_op_o,
    input  logic        ingress_mshr_inval_ready_i,

    // Memory read and forward requests toward kn_mem
    output logic         mshr_mem_req_valid_o,
    output kn_mshr_req_t mshr_mem_req_o,
    input  logic         mem_mshr_req_ready_i,
    input  logic         mem_mshr_req_blocked_i,

    // Fill accepted by kn_data and tracked writes completed
    input logic                 mem_mshr_fill_i,
    input logic [KN_MSHR_W-1:0] mem_mshr_fill_idx_i,
    input logic                 mem_mshr_trk_freed_i,
    input logic [KN_LINE_W-1:0] mem_mshr_trk_freed_line_i,

    // Line of an entry, for the memory read error record, a cycle after
    // the fill that names it
    input  logic [KN_MSHR_W-1:0] mem_mshr_line_idx_i,
    output logic [KN_LINE_W-1:0] mshr_mem_line_o
);

  localparam int unsigned CountW = KN_SEC_W + 1;

  logic [NUM_ENTRIES-1:0] merging;
  logic [NUM_ENTRIES-1:0] retire_wait;
  logic [NUM_ENTRIES-1:0][CountW-1:0] count;
  logic [NUM_ENTRIES-1:0] park_release;
  logic [KN_MSHR_W-1:0] done_idx;
  logic done_no_alloc;

  kn_mshr_cam #(
      .NUM_SETS   (NUM_SETS),
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_cam (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .tagpipe_mshr_set_t1_i         (tagpipe_mshr_set_t1_i),
      .tagpipe_mshr_line_t2_i        (tagpipe_mshr_line_t2_i),
      .mshr_tagpipe_hit_t2_o         (mshr_tagpipe_hit_t2_o),
      .mshr_tagpipe_idx_t2_o         (mshr_tagpipe_idx_t2_o),
      .mshr_tagpipe_no_alloc_t2_o    (mshr_tagpipe_no_alloc_t2_o),
      .mshr_tagpipe_wr_reserved_t2_o (mshr_tagpipe_wr_reserved_t2_o),
      .mshr_tagpipe_merging_t2_o     (mshr_tagpipe_merging_t2_o),
      .mshr_tagpipe_sec_full_t2_o    (mshr_tagpipe_sec_full_t2_o),
      .mshr_tagpipe_sec_count_t2_o   (mshr_tagpipe_sec_count_t2_o),
      .mshr_tagpipe_pending_ways_t2_o(mshr_tagpipe_pending_ways_t2_o),
      .tagpipe_mshr_repair_ways_t2_i (tagpipe_mshr_repair_ways_t2_i),
      .mshr_tagpipe_repair_t2_o      (mshr_tagpipe_repair_t2_o),
      .mshr_tagpipe_repair_info_t2_o (mshr_tagpipe_repair_info_t2_o),
      .mshr_tagpipe_free_count_t2_o  (mshr_tagpipe_free_count_t2_o),
      .mshr_tagpipe_free_count_t3_o  (mshr_tagpipe_free_count_t3_o),
      .tagpipe_mshr_alloc_t4_i       (tagpipe_mshr_alloc_t4_i),
      .tagpipe_mshr_alloc_info_t4_i  (tagpipe_mshr_alloc_info_t4_i),
      .tagpipe_mshr_append_t4_i      (tagpipe_mshr_append_t4_i),
      .tagpipe_mshr_append_idx_t4_i  (tagpipe_mshr_append_idx_t4_i),
      .tagpipe_mshr_append_op_t4_i   (tagpipe_mshr_sec_t4_i.op),
      .mshr_tagpipe_alloc_idx_t4_o   (mshr_tagpipe_alloc_idx_t4_o),
      .tagpipe_mshr_repair_done_t4_i (tagpipe_mshr_repair_done_t4_i),
      .tagpipe_mshr_inval_done_t4_i  (tagpipe_mshr_inval_done_t4_i),
      .tagpipe_mshr_inval_idx_t4_i   (tagpipe_mshr_inval_idx_t4_i),
      .mshr_tagpipe_retire_o         (mshr_tagpipe_retire_o),
      .mshr_tagpipe_retire_idx_o     (mshr_tagpipe_retire_idx_o),
      .mshr_tagpipe_retire_line_o    (mshr_tagpipe_retire_line_o),
      .data_mshr_merge_done_i        (data_mshr_merge_done_i),
      .data_mshr_merge_err_i         (data_mshr_merge_err_i),
      .done_idx_i                    (done_idx),
      .done_no_alloc_i               (done_no_alloc),
      .merging_i                     (merging),
      .retire_wait_i                 (retire_wait),
      .count_i                       (count),
      .mem_mshr_trk_freed_i          (mem_mshr_trk_freed_i),
      .mem_mshr_trk_freed_line_i     (mem_mshr_trk_freed_line_i),
      .park_release_o                (park_release)
  );

  kn_mshr_issue #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_issue (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .tagpipe_mshr_alloc_t4_i     (tagpipe_mshr_alloc_t4_i),
      .tagpipe_mshr_alloc_info_t4_i(tagpipe_mshr_alloc_info_t4_i),
      .alloc_idx_i                 (mshr_tagpipe_alloc_idx_t4_o),
      .tagpipe_mshr_inval_done_t4_i(tagpipe_mshr_inval_done_t4_i),
      .tagpipe_mshr_inval_idx_t4_i (tagpipe_mshr_inval_idx_t4_i),
      .retire_i                    (mshr_tagpipe_retire_o),
      .retire_idx_i                (mshr_tagpipe_retire_idx_o),
      .data_mshr_merge_start_i     (data_mshr_merge_start_i),
      .data_mshr_merge_idx_i       (data_mshr_merge_idx_i),
      .data_mshr_merge_done_i      (data_mshr_merge_done_i),
      .data_mshr_merge_err_i       (data_mshr_merge_err_i),
      .done_idx_i                  (done_idx),
      .done_no_alloc_i             (done_no_alloc),
      .merging_o                   (merging),
      .retire_wait_o               (retire_wait),
      .mshr_ingress_inval_valid_o  (mshr_ingress_inval_valid_o),
      .mshr_ingress_inval_op_o     (mshr_ingress_inval_op_o),
      .ingress_mshr_inval_ready_i  (ingress_mshr_inval_ready_i),
      .mshr_mem_req_valid_o        (mshr_mem_req_valid_o),
      .mshr_mem_req_o              (mshr_mem_req_o),
      .mem_mshr_req_ready_i        (mem_mshr_req_ready_i),
      .mem_mshr_req_blocked_i      (mem_mshr_req_blocked_i),
      .mem_mshr_fill_i             (mem_mshr_fill_i),
      .mem_mshr_fill_idx_i         (mem_mshr_fill_idx_i),
      .park_release_i              (park_release),
      .mem_mshr_line_idx_i         (mem_mshr_line_idx_i),
      .mshr_mem_line_o             (mshr_mem_line_o)
  );

  kn_mshr_list #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_list (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .hit_t2_i                    (mshr_tagpipe_hit_t2_o),
      .hit_idx_t2_i                (mshr_tagpipe_idx_t2_o),
      .merging_t2_i                (mshr_tagpipe_merging_t2_o),
      .sec_full_t2_i               (mshr_tagpipe_sec_full_t2_o),
      .tagpipe_mshr_alloc_t4_i     (tagpipe_mshr_alloc_t4_i),
      .tagpipe_mshr_alloc_info_t4_i(tagpipe_mshr_alloc_info_t4_i),
      .alloc_idx_i                 (mshr_tagpipe_alloc_idx_t4_o),
      .tagpipe_mshr_append_t4_i    (tagpipe_mshr_append_t4_i),
      .tagpipe_mshr_append_idx_t4_i(tagpipe_mshr_append_idx_t4_i),
      .tagpipe_mshr_sec_t4_i       (tagpipe_mshr_sec_t4_i),
      .count_o                     (count),
      .data_mshr_merge_start_i     (data_mshr_merge_start_i),
      .data_mshr_merge_idx_i       (data_mshr_merge_idx_i),
      .mshr_data_info_o            (mshr_data_info_o),
      .mshr_data_sec_valid_o       (mshr_data_sec_valid_o),
      .mshr_data_sec_o             (mshr_data_sec_o),
      .mshr_data_sec_last_o        (mshr_data_sec_last_o),
      .data_mshr_sec_pop_i         (data_mshr_sec_pop_i),
      .data_mshr_merge_done_i      (data_mshr_merge_done_i),
      .done_idx_o                  (done_idx),
      .done_no_alloc_o             (done_no_alloc)
  );

endmodule
