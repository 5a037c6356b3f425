// T4 commit and T5 issue of the tag pipeline: the commit record of T4 goes
// out to the MSHR, the memory write path, the response FIFO, ingress and
// maintenance, and the data-bank operation is registered for T5.
module kn_tp_commit
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned TAG_W = KN_LINE_W - SET_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation and its record in T4, of which only the fields that leave
    // the pipe are read
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_pipe_op_t                op_t4_i,
    input kn_tp_dec_t                 dec_t4_i,
    input kn_tp_entry_t [KN_WAYS-1:0] entry_t4_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // MSHR
    output logic                           mshr_alloc_t4_o,
    output kn_mshr_alloc_t                 mshr_alloc_info_t4_o,
    output logic                           mshr_append_t4_o,
    output logic           [KN_MSHR_W-1:0] mshr_append_idx_t4_o,
    output kn_sec_t                        mshr_sec_t4_o,
    output logic                           mshr_inval_done_t4_o,
    output logic           [KN_MSHR_W-1:0] mshr_inval_idx_t4_o,

    // Memory writes and forwarding pin
    output logic                             mem_wr_alloc_t4_o,
    output kn_mem_wr_alloc_t                 mem_wr_alloc_info_t4_o,
    input  logic             [  KN_WB_W-1:0] mem_wb_idx_t4_i,
    input  logic             [KN_MTRK_W-1:0] mem_trk_idx_t4_i,
    output logic                             mem_fwd_pin_t4_o,
    output logic             [  KN_WB_W-1:0] mem_fwd_pin_idx_t4_o,

    // Response FIFO and acknowledgements
    output logic        data_rsp_reserve_t4_o,
    output logic        data_ack_reserve_t4_o,
    output logic        data_ack_t4_o,
    output kn_rsp_ack_t data_ack_info_t4_o,

    // Ingress and maintenance
    output logic                 ingress_wdb_free_o,
    output logic [ KN_WDB_W-1:0] ingress_wdb_free_idx_o,
    output logic                 ingress_miss_alloc_o,
    output logic [KN_PART_W-1:0] ingress_miss_part_o,
    output logic                 maint_commit_o,
    output logic                 maint_replay_o,

    // Data banks in T5
    output logic        data_valid_t5_o,
    output kn_data_op_t data_op_t5_o
);

  logic [SET_W-1:0] set_t4;

  assign set_t4 = op_t4_i.line[SET_W-1:0];

  // MSHR
  kn_mshr_alloc_t alloc_info_t4;

  always_comb begin
    alloc_info_t4 = dec_t4_i.alloc;
    alloc_info_t4.wr_wb_idx = mem_wb_idx_t4_i;
    alloc_info_t4.wr_trk_idx = mem_trk_idx_t4_i;
  end

  assign mshr_alloc_t4_o = dec_t4_i.mshr_alloc;
  assign mshr_alloc_info_t4_o = alloc_info_t4;
  assign mshr_append_t4_o = dec_t4_i.mshr_append;
  assign mshr_append_idx_t4_o = dec_t4_i.mshr_idx;

  always_comb begin
    mshr_sec_t4_o = '0;
    mshr_sec_t4_o.op = op_t4_i.op;
    mshr_sec_t4_o.port = op_t4_i.port;
    mshr_sec_t4_o.axi_id = op_t4_i.axi_id;
    mshr_sec_t4_o.tag = op_t4_i.tag;
    mshr_sec_t4_o.excl = dec_t4_i.sec_excl;
    mshr_sec_t4_o.has_wdb = op_t4_i.op inside {KN_OP_WRITE, KN_OP_ATOMIC};
    mshr_sec_t4_o.wdb_idx = op_t4_i.wdb_idx;
    mshr_sec_t4_o.amo = op_t4_i.amo;
  end

  assign mshr_inval_done_t4_o = dec_t4_i.inval_done;
  assign mshr_inval_idx_t4_o = op_t4_i.mshr;

  // Memory writes
  assign mem_wr_alloc_t4_o = dec_t4_i.mem_alloc;
  assign mem_wr_alloc_info_t4_o = '{
          line: dec_t4_i.mem_line,
          part: dec_t4_i.mem_part,
          wb_idx: mem_wb_idx_t4_i,
          trk_idx: mem_trk_idx_t4_i
      };
  assign mem_fwd_pin_t4_o = dec_t4_i.fwd_pin;
  assign mem_fwd_pin_idx_t4_o = dec_t4_i.fwd_idx;

  // Responses
  assign data_rsp_reserve_t4_o = dec_t4_i.rsp_reserve;
  assign data_ack_reserve_t4_o = dec_t4_i.ack_reserve;
  assign data_ack_t4_o = dec_t4_i.ack_now;
  assign data_ack_info_t4_o = '{
          port: op_t4_i.port,
          idx: op_t4_i.tag[KN_WTRK_W-1:0],
          resp: dec_t4_i.ack_resp,
          amo_data: '0
      };

  // Ingress and maintenance
  assign ingress_wdb_free_o = dec_t4_i.wdb_free;
  assign ingress_wdb_free_idx_o = op_t4_i.wdb_idx;
  assign ingress_miss_alloc_o = dec_t4_i.miss_token;
  assign ingress_miss_part_o = op_t4_i.part;
  assign maint_commit_o = dec_t4_i.maint_commit;
  assign maint_replay_o = dec_t4_i.maint_replay;

  // Line held by the way the data operation reads. A victim or clean read
  // takes the victim's line from the memory write, which never carries a
  // write's own line then because a write only evicts clean lines. Scrubs
  // and corrections name set and way only, so their line is the way's tag.
  logic [KN_LINE_W-1:0] data_line_t4;

  always_comb begin
    if (dec_t4_i.victim) begin
      data_line_t4 = dec_t4_i.mem_line;
    end else if (op_t4_i.by_way) begin
      data_line_t4 = {entry_t4_i[dec_t4_i.way].tag[TAG_W-1:0], set_t4};
    end else begin
      data_line_t4 = op_t4_i.line;
    end
  end

  // T5: issue to the data banks
  kn_data_op_t data_op_t5_q;
  logic data_valid_t5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_t5_q <= 1'b0;
    end else begin
      data_valid_t5_q <= dec_t4_i.data_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    data_op_t5_q <= '{
        dop: dec_t4_i.dop,
        set: KN_SET_W_MAX'(set_t4),
        way: dec_t4_i.way,
        line: data_line_t4,
        port: op_t4_i.port,
        tag: op_t4_i.tag,
        excl_ok: dec_t4_i.excl_ok,
        victim: dec_t4_i.victim,
        wb_idx: mem_wb_idx_t4_i,
        wdb_idx: op_t4_i.wdb_idx,
        amo: op_t4_i.amo,
        ack_late: dec_t4_i.ack_late,
        fix_tag: dec_t4_i.fix_tag
    };
  end

  assign data_valid_t5_o = data_valid_t5_q;
  assign data_op_t5_o = data_op_t5_q;

endmodule
