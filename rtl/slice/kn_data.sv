// Data array: four set-interleaved banks with read-modify-write, row locks,
// fill merge, victim reads and the response FIFOs. An operation is issued from
// its bank queue (or straight from T5 into an idle bank) into the bank command
// register, reads the bank in the access stage, waits in the bank row register
// in the row stage and is checked in the read stage; a read-modify-write then
// merges in the modify stage and loads its write into the command register
// from the write stage. Fills and the writes use the cycles a bank has free.
module kn_data
  import kn_pkg::*;
  import kn_data_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag-pipe issue in T5
    input logic        tagpipe_data_valid_t5_i,
    input kn_data_op_t tagpipe_data_op_t5_i,

    // RMW row locks looked up in T2
    input  logic [  SET_W-1:0] tagpipe_data_set_t2_i,
    output logic [KN_WAYS-1:0] data_tagpipe_locked_ways_t2_o,
    output logic               data_tagpipe_rmw_done_o,
    output logic [  SET_W-1:0] data_tagpipe_rmw_done_set_o,

    // Response FIFO reservation and acknowledgements from T4
    output logic        [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_rsp_free_o,
    output logic        [$clog2(KN_RSP_FIFO_DEPTH):0] data_tagpipe_ack_free_o,
    output logic                                      data_tagpipe_merge_wait_o,
    output logic                                      data_tagpipe_rsp_freed_o,
    input  logic                                      tagpipe_data_rsp_reserve_t4_i,
    input  logic                                      tagpipe_data_ack_reserve_t4_i,
    input  logic                                      tagpipe_data_ack_t4_i,
    input  kn_rsp_ack_t                               tagpipe_data_ack_info_t4_i,

    // Write-data buffer in kn_ingress
    output logic                     data_ingress_wdb_rd_o,
    output logic      [KN_WDB_W-1:0] data_ingress_wdb_rd_idx_o,
    input  kn_wdata_t                ingress_data_wdb_rd_data_i,
    output logic                     data_ingress_wdb_free_o,
    output logic      [KN_WDB_W-1:0] data_ingress_wdb_free_idx_o,

    // ECC correction requests and fill starvation guard
    output logic                    data_ingress_fix_valid_o,
    output logic [KN_SET_W_MAX-1:0] data_ingress_fix_set_o,
    output logic [    KN_WAY_W-1:0] data_ingress_fix_way_o,
    input  logic                    ingress_data_fix_ready_i,
    output logic                    data_ingress_bubble_req_o,

    // Fills and the fill merge
    input  logic                          mem_data_fill_valid_i,
    input  kn_fill_t                      mem_data_fill_i,
    output logic                          data_mem_fill_ready_o,
    output logic                          data_mshr_merge_start_o,
    output logic          [KN_MSHR_W-1:0] data_mshr_merge_idx_o,
    input  kn_mshr_info_t                 mshr_data_info_i,
    input  logic                          mshr_data_sec_valid_i,
    input  kn_sec_t                       mshr_data_sec_i,
    input  logic                          mshr_data_sec_last_i,
    output logic                          data_mshr_sec_pop_o,
    output logic                          data_mshr_merge_done_o,
    output logic          [KN_MSHR_W-1:0] data_mshr_merge_done_idx_o,
    output logic                          data_mshr_merge_err_o,

    // Write-back data toward kn_mem
    output logic        data_mem_wb_valid_o,
    output kn_wb_data_t data_mem_wb_o,

    // Response network toward kn_dist
    output logic                            slice_dist_rdata_valid_o,
    output kn_rsp_data_t                    slice_dist_rdata_o,
    input  logic         [KN_MAX_PORTS-1:0] dist_slice_rdata_credit_i,
    output logic                            slice_dist_ack_valid_o,
    output kn_rsp_ack_t                     slice_dist_ack_o,
    input  logic         [KN_MAX_PORTS-1:0] dist_slice_ack_credit_i,

    // Way power, scrub reads, injection and errors
    input  logic       [KN_WAYS-1:0] maint_data_pwr_down_i,
    input  logic                     csr_inject_i,
    input  kn_inject_t               csr_inject_cfg_i,
    output logic                     data_csr_inject_done_o,
    output logic                     data_err_valid_o,
    output kn_err_t                  data_err_o,
    input  logic                     err_data_ready_i
);

  localparam int unsigned Banks = KN_BANKS;
  localparam int unsigned QueueDepth = KN_BANK_QUEUE_DEPTH;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned Slots = KN_FILL_QUEUE_DEPTH;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned GranBytes = KN_GRAN_W / 8;
  localparam int unsigned RowW = SET_W - KN_BANK_W;
  localparam int unsigned ErrCountW = $clog2(KN_ERR_FIFO_DEPTH + 1);
  localparam int unsigned FixCountW = $clog2(KN_FIX_FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Stage registers

  logic acc_valid_q;
  kn_data_rd_t acc_q;
  logic row_valid_q;
  kn_data_rd_t row_q;
  kn_wdata_t row_wdata_q;
  logic rd_valid_q;
  kn_data_rd_t rd_q;
  kn_wdata_t rd_wdata_q;
  logic mod_valid_q;
  kn_data_mod_t mod_q;
  logic wr_valid_q;
  kn_data_wr_t wr_q;
  logic full_valid_q;
  kn_data_full_t full_q;

  // Merge and fill queue
  logic merge_wdb_rd;
  logic merge_wdb_want;
  logic [KN_WDB_W-1:0] merge_wdb_idx;
  logic merge_rsp_take;
  logic merge_ack_take;
  logic merge_rsp_avail;
  logic merge_ack_avail;
  logic merge_rsp_valid;
  kn_rsp_data_t merge_rsp;
  logic merge_ack_valid;
  kn_rsp_ack_t merge_ack;
  logic [Slots-1:0] slot_bank;
  logic [Slots-1:0] slot_wb;
  logic [Slots-1:0] slot_starved;
  logic [Slots-1:0][SET_W-1:0] slot_set;
  logic [Slots-1:0][KN_WAY_W-1:0] slot_way;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Slots-1:0] slot_row_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SlotW-1:0] slot_head;
  logic fill_write;
  logic [SlotW-1:0] fill_write_idx;
  logic [SET_W-1:0] fill_write_set;
  logic [KN_WAY_W-1:0] fill_write_way;
  logic [KN_DATA_W-1:0] fill_write_data;
  logic wb_send;
  logic [SlotW-1:0] wb_send_idx;
  kn_wb_data_t wb_send_line;
  logic fill_starve;

  // ---------------------------------------------------------------------------
  // Bank queues, command registers and arrays

  logic [Banks-1:0] bank_push;
  logic [Banks-1:0] bank_pop;
  logic [Banks-1:0] head_valid;
  kn_data_op_t [Banks-1:0] head_op;
  logic [Banks-1:0][QueueCountW-1:0] queue_count;
  logic [Banks-1:0][KN_WAYS-1:0] queue_lock_ways;
  logic [Banks-1:0][Slots-1:0] fill_conflict;
  logic [Banks-1:0] bank_access;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0] bank_load;
  logic [Banks-1:0][RowW-1:0] bank_row;
  logic [Banks-1:0][KN_WAY_W-1:0] bank_way;
  logic [Banks-1:0][KN_ROW_W-1:0] bank_wdata;
  logic [Banks-1:0][KN_ROW_W-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    kn_data_bank #(
        .NUM_SETS   (NUM_SETS),
        .QUEUE_DEPTH(QueueDepth),
        .FILL_SLOTS (Slots)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .push_i         (bank_push[b]),
        .push_op_i      (tagpipe_data_op_t5_i),
        .pop_i          (bank_pop[b]),
        .head_valid_o   (head_valid[b]),
        .head_op_o      (head_op[b]),
        .count_o        (queue_count[b]),
        .lock_set_i     (tagpipe_data_set_t2_i),
        .lock_ways_o    (queue_lock_ways[b]),
        .fill_set_i     (slot_set),
        .fill_way_i     (slot_way),
        .fill_conflict_o(fill_conflict[b]),
        .pwr_down_i     (maint_data_pwr_down_i),
        .access_i       (bank_access[b]),
        .write_i        (bank_write[b]),
        .load_i         (bank_load[b]),
        .row_i          (bank_row[b]),
        .way_i          (bank_way[b]),
        .wdata_i        (bank_wdata[b]),
        .rdata_o        (bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Row locks: a read-modify-write holds its row from issue until its write
  // stage has loaded the bank command

  logic [KN_RMW_STAGES-1:0] lock_valid;
  logic [KN_RMW_STAGES-1:0][KN_SET_W_MAX-1:0] lock_set;
  logic [KN_RMW_STAGES-1:0][KN_WAY_W-1:0] lock_way;
  logic row_lock;
  logic rd_lock;

  assign row_lock = row_valid_q && row_q.rmw;
  assign rd_lock = rd_valid_q && rd_q.rmw;
  assign lock_valid = {wr_valid_q, mod_valid_q, rd_lock, row_lock, acc_valid_q && acc_q.rmw};
  assign lock_set = {wr_q.set, mod_q.op.set, rd_q.op.set, row_q.op.set, acc_q.op.set};
  assign lock_way = {wr_q.way, mod_q.op.way, rd_q.op.way, row_q.op.way, acc_q.op.way};

  // Locks seen in T2: queued, in flight, and the operation in T5 that enters
  // its queue or the command register at the end of this cycle
  logic t5_rmw;

  assign t5_rmw = tagpipe_data_valid_t5_i && ((tagpipe_data_op_t5_i.dop == KN_DOP_RMW)
      || (tagpipe_data_op_t5_i.dop == KN_DOP_ECC_FIX));

  always_comb begin
    data_tagpipe_locked_ways_t2_o = queue_lock_ways[tagpipe_data_set_t2_i[KN_BANK_W-1:0]];
    if (t5_rmw && (tagpipe_data_op_t5_i.set[SET_W-1:0] == tagpipe_data_set_t2_i)) begin
      data_tagpipe_locked_ways_t2_o[tagpipe_data_op_t5_i.way] = 1'b1;
    end
    for (int unsigned s = 0; s < KN_RMW_STAGES; s++) begin
      if (lock_valid[s] && (lock_set[s][SET_W-1:0] == tagpipe_data_set_t2_i)) begin
        data_tagpipe_locked_ways_t2_o[lock_way[s]] = 1'b1;
      end
    end
  end

  assign data_tagpipe_rmw_done_o = wr_valid_q;
  assign data_tagpipe_rmw_done_set_o = wr_q.set[SET_W-1:0];

  // ---------------------------------------------------------------------------
  // Issue

  logic [Banks-1:0] busy_now;
  logic [Banks-1:0] busy_next;
  logic [Banks-1:0] bank_read;
  logic issue;
  logic [KN_BANK_W-1:0] issue_bank;
  kn_data_rd_t issue_rec;
  logic issue_wdb;
  logic [KN_WDB_W-1:0] issue_wdb_idx;
  logic issue_full;
  logic fill_pick;
  logic err_room;
  logic fix_room;
  logic local_valid;
  kn_data_fix_t local_fix;
  logic local_take;
  logic [ErrCountW-1:0] err_count;
  logic [FixCountW-1:0] fix_count;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      busy_now[b] = (wr_valid_q && (wr_q.bank == KN_BANK_W'(b)))
          || (full_valid_q && (full_q.bank == KN_BANK_W'(b)));
      busy_next[b] = mod_valid_q && (mod_q.bank == KN_BANK_W'(b));
    end
  end

  // A read is issued only with an entry kept for the error event and for the
  // correction request it may push, counting the reads already in flight
  always_comb begin
    logic [2:0] err_flight;
    logic [2:0] fix_flight;
    err_flight = 3'(acc_valid_q && acc_q.log_err) + 3'(row_valid_q && row_q.log_err)
        + 3'(rd_valid_q && rd_q.log_err);
    fix_flight = 3'(acc_valid_q && acc_q.ask_fix) + 3'(row_valid_q && row_q.ask_fix)
        + 3'(rd_valid_q && rd_q.ask_fix);
    err_room = 32'(KN_ERR_FIFO_DEPTH) - 32'(err_count) > 32'(err_flight);
    fix_room = 32'(KN_FIX_FIFO_DEPTH) - 32'(fix_count) + 32'(!local_valid) > 32'(fix_flight);
  end

  kn_data_issue #(
      .NUM_SETS  (NUM_SETS),
      .FILL_SLOTS(Slots)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t5_valid_i      (tagpipe_data_valid_t5_i),
      .t5_op_i         (tagpipe_data_op_t5_i),
      .head_valid_i    (head_valid),
      .head_op_i       (head_op),
      .push_o          (bank_push),
      .pop_o           (bank_pop),
      .lock_valid_i    (lock_valid),
      .lock_set_i      (lock_set),
      .lock_way_i      (lock_way),
      .busy_now_i      (busy_now),
      .busy_next_i     (busy_next),
      .merge_wdb_want_i(merge_wdb_want),
      .err_room_i      (err_room),
      .fix_room_i      (fix_room),
      .fix_valid_i     (local_valid),
      .fix_set_i       (local_fix.set),
      .fix_way_i       (local_fix.way),
      .fix_take_o      (local_take),
      .issue_o         (issue),
      .issue_bank_o    (issue_bank),
      .issue_rec_o     (issue_rec),
      .issue_wdb_o     (issue_wdb),
      .issue_wdb_idx_o (issue_wdb_idx),
      .issue_full_o    (issue_full),
      .slot_bank_i     (slot_bank),
      .slot_wb_i       (slot_wb),
      .slot_starved_i  (slot_starved),
      .slot_set_i      (slot_set),
      .slot_way_i      (slot_way),
      .slot_head_i     (slot_head),
      .fill_conflict_i (fill_conflict),
      .slot_row_ok_o   (slot_row_ok),
      .fill_pick_o     (fill_pick),
      .fill_write_o    (fill_write),
      .fill_write_idx_o(fill_write_idx),
      .fill_write_set_o(fill_write_set),
      .fill_write_way_o(fill_write_way),
      .bank_read_o     (bank_read)
  );

  // Write-data buffer port: the merge first, then the issued operation. A
  // line is released in the cycle it is read for the last time.
  assign data_ingress_wdb_rd_o = merge_wdb_rd || (issue && issue_wdb);
  assign data_ingress_wdb_rd_idx_o = merge_wdb_rd ? merge_wdb_idx : issue_wdb_idx;
  assign data_ingress_wdb_free_o = data_ingress_wdb_rd_o;
  assign data_ingress_wdb_free_idx_o = data_ingress_wdb_rd_idx_o;

  // ---------------------------------------------------------------------------
  // Bank commands

  kn_data_port #(
      .NUM_SETS(NUM_SETS)
  ) u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wr_valid_q),
      .wr_i            (wr_q),
      .full_valid_i    (full_valid_q),
      .full_i          (full_q),
      .full_data_i     (ingress_data_wdb_rd_data_i.data),
      .fill_pick_i     (fill_pick),
      .fill_write_i    (fill_write),
      .fill_set_i      (fill_write_set),
      .fill_way_i      (fill_write_way),
      .fill_data_i     (fill_write_data),
      .bank_read_i     (bank_read),
      .read_row_i      (issue_rec.op.set[SET_W-1:KN_BANK_W]),
      .read_way_i      (issue_rec.op.way),
      .csr_inject_i    (csr_inject_i),
      .csr_inject_cfg_i(csr_inject_cfg_i),
      .inject_done_o   (data_csr_inject_done_o),
      .bank_access_o   (bank_access),
      .bank_write_o    (bank_write),
      .bank_load_o     (bank_load),
      .bank_row_o      (bank_row),
      .bank_way_o      (bank_way),
      .bank_wdata_o    (bank_wdata)
  );

  // ---------------------------------------------------------------------------
  // Access stage, or the full-line write waiting for its WDB line

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q  <= 1'b0;
      full_valid_q <= 1'b0;
    end else begin
      acc_valid_q  <= issue && !issue_full;
      full_valid_q <= issue && issue_full;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      acc_q <= issue_rec;
      full_q.bank <= issue_bank;
      full_q.set <= issue_rec.op.set;
      full_q.way <= issue_rec.op.way;
    end
  end

  // ---------------------------------------------------------------------------
  // Row stage: the bank row register loads the row read in the access stage

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= acc_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_q) begin
      row_q <= acc_q;
    end
    if (acc_valid_q && ((acc_q.dop == KN_DOP_RMW) || (acc_q.dop == KN_DOP_WRITE_AROUND))) begin
      row_wdata_q <= ingress_data_wdb_rd_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= row_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      rd_q <= row_q;
    end
    if (row_valid_q && ((row_q.dop == KN_DOP_RMW) || (row_q.dop == KN_DOP_WRITE_AROUND))) begin
      rd_wdata_q <= row_wdata_q;
    end
  end

  // The error record takes the set bits of its line from the set, so no
  // stage holds them
  kn_data_rd_t rd_rec;

  always_comb begin
    rd_rec = rd_q;
    rd_rec.op.line[SET_W-1:0] = rd_q.op.set[SET_W-1:0];
  end

  logic [KN_DATA_W-1:0] rd_data;
  logic [KN_GRANS-1:0] rd_double;
  logic rd_rsp_valid;
  kn_rsp_data_t rd_rsp;
  logic rd_ack_valid;
  kn_rsp_ack_t rd_ack;
  kn_data_fix_t fix_head;

  kn_data_read #(
      .FILL_SLOTS(Slots)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_valid_i   (rd_valid_q),
      .rd_i         (rd_rec),
      .row_i        (bank_rdata[rd_q.bank]),
      .wdata_i      (rd_wdata_q),
      .data_o       (rd_data),
      .double_o     (rd_double),
      .rsp_valid_o  (rd_rsp_valid),
      .rsp_o        (rd_rsp),
      .ack_valid_o  (rd_ack_valid),
      .ack_o        (rd_ack),
      .slot_wb_i    (slot_wb),
      .slot_head_i  (slot_head),
      .send_line_i  (wb_send_line),
      .wb_send_o    (wb_send),
      .wb_send_idx_o(wb_send_idx),
      .wb_valid_o   (data_mem_wb_valid_o),
      .wb_o         (data_mem_wb_o),
      .err_valid_o  (data_err_valid_o),
      .err_o        (data_err_o),
      .err_ready_i  (err_data_ready_i),
      .err_count_o  (err_count),
      .fix_valid_o  (data_ingress_fix_valid_o),
      .fix_o        (fix_head),
      .fix_ready_i  (ingress_data_fix_ready_i),
      .fix_count_o  (fix_count),
      .local_valid_o(local_valid),
      .local_o      (local_fix),
      .local_take_i (local_take)
  );

  assign data_ingress_fix_set_o = fix_head.set;
  assign data_ingress_fix_way_o = fix_head.way;

  // ---------------------------------------------------------------------------
  // Modify stage: byte merge, atomic or plain correction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_valid_q <= 1'b0;
    end else begin
      mod_valid_q <= rd_valid_q && rd_q.rmw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q && rd_q.rmw) begin
      mod_q.op <= rd_q.op;
      mod_q.bank <= rd_q.bank;
      mod_q.data <= rd_data;
      mod_q.double_err <= rd_double;
      mod_q.wdata <= rd_wdata_q;
    end
  end

  logic [KN_DATA_W-1:0] amo_line;
  logic [KN_DATA_W-1:0] mod_line;
  logic [KN_GRANS-1:0] mod_poison;
  logic [$clog2(KN_GRANS)-1:0] mod_amo_gran;

  // The modify stage needs the new line only; the old value left with the
  // acknowledgement in the read stage
  /* verilator lint_off PINCONNECTEMPTY */
  kn_amo_alu u_alu (
      .amo_i  (mod_q.op.amo),
      .line_i (mod_q.data),
      .wdata_i(mod_q.wdata.data),
      .line_o (amo_line),
      .strb_o (),
      .old_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign mod_amo_gran = mod_q.op.amo.offset[KN_OFFS_W-1:3];

  // A granule with an uncorrectable error keeps failing unless the write
  // covers it whole; its merged bytes are stored under the poison syndrome
  always_comb begin
    mod_line   = mod_q.data;
    mod_poison = mod_q.double_err;
    if (mod_q.op.dop == KN_DOP_RMW) begin
      if (mod_q.op.amo.op != KN_AMO_NONE) begin
        if (!mod_q.double_err[mod_amo_gran]) begin
          mod_line = amo_line;
        end
      end else begin
        for (int unsigned b = 0; b < KN_STRB_W; b++) begin
          if (mod_q.wdata.strb[b]) begin
            mod_line[b*8+:8] = mod_q.wdata.data[b*8+:8];
          end
        end
        for (int unsigned g = 0; g < KN_GRANS; g++) begin
          if (&mod_q.wdata.strb[g*GranBytes+:GranBytes]) begin
            mod_poison[g] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage: loads the RMW write into its bank command

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= mod_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mod_valid_q) begin
      wr_q.bank <= mod_q.bank;
      wr_q.set <= mod_q.op.set;
      wr_q.way <= mod_q.op.way;
      wr_q.data <= mod_line;
      wr_q.poison <= mod_poison;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill merge

  kn_fill_merge #(
      .NUM_SETS  (NUM_SETS),
      .FILL_SLOTS(Slots)
  ) u_merge (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fill_valid_i     (mem_data_fill_valid_i),
      .fill_i           (mem_data_fill_i),
      .fill_ready_o     (data_mem_fill_ready_o),
      .start_o          (data_mshr_merge_start_o),
      .start_idx_o      (data_mshr_merge_idx_o),
      .info_i           (mshr_data_info_i),
      .sec_valid_i      (mshr_data_sec_valid_i),
      .sec_i            (mshr_data_sec_i),
      .sec_last_i       (mshr_data_sec_last_i),
      .sec_pop_o        (data_mshr_sec_pop_o),
      .done_o           (data_mshr_merge_done_o),
      .done_idx_o       (data_mshr_merge_done_idx_o),
      .done_err_o       (data_mshr_merge_err_o),
      .rsp_avail_i      (merge_rsp_avail),
      .ack_avail_i      (merge_ack_avail),
      .rsp_take_o       (merge_rsp_take),
      .ack_take_o       (merge_ack_take),
      .wait_o           (data_tagpipe_merge_wait_o),
      .wdb_want_o       (merge_wdb_want),
      .wdb_rd_o         (merge_wdb_rd),
      .wdb_idx_o        (merge_wdb_idx),
      .wdb_data_i       (ingress_data_wdb_rd_data_i),
      .rsp_valid_o      (merge_rsp_valid),
      .rsp_o            (merge_rsp),
      .ack_valid_o      (merge_ack_valid),
      .ack_o            (merge_ack),
      .slot_bank_o      (slot_bank),
      .slot_wb_o        (slot_wb),
      .slot_starved_o   (slot_starved),
      .slot_set_o       (slot_set),
      .slot_way_o       (slot_way),
      .slot_head_o      (slot_head),
      .slot_write_i     (fill_write),
      .slot_write_idx_i (fill_write_idx),
      .slot_send_i      (wb_send),
      .slot_send_idx_i  (wb_send_idx),
      .slot_write_data_o(fill_write_data),
      .slot_send_line_o (wb_send_line),
      .starve_o         (fill_starve)
  );

  // ---------------------------------------------------------------------------
  // Response FIFOs, reservations and empty pick slots

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(KN_RSP_FIFO_DEPTH + 1)-1:0] rsp_count;
  logic [$clog2(KN_RSP_FIFO_DEPTH + 1)-1:0] ack_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kn_data_rsp u_rsp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rsp_reserve_i    (tagpipe_data_rsp_reserve_t4_i),
      .ack_reserve_i    (tagpipe_data_ack_reserve_t4_i),
      .merge_rsp_take_i (merge_rsp_take),
      .merge_ack_take_i (merge_ack_take),
      .merge_wait_i     (data_tagpipe_merge_wait_o),
      .merge_rsp_avail_o(merge_rsp_avail),
      .merge_ack_avail_o(merge_ack_avail),
      .rsp_free_o       (data_tagpipe_rsp_free_o),
      .ack_free_o       (data_tagpipe_ack_free_o),
      .freed_o          (data_tagpipe_rsp_freed_o),
      .merge_rsp_valid_i(merge_rsp_valid),
      .merge_rsp_i      (merge_rsp),
      .read_rsp_valid_i (rd_rsp_valid),
      .read_rsp_i       (rd_rsp),
      .merge_ack_valid_i(merge_ack_valid),
      .merge_ack_i      (merge_ack),
      .read_ack_valid_i (rd_ack_valid),
      .read_ack_i       (rd_ack),
      .t4_ack_valid_i   (tagpipe_data_ack_t4_i),
      .t4_ack_i         (tagpipe_data_ack_info_t4_i),
      .rdata_valid_o    (slice_dist_rdata_valid_o),
      .rdata_o          (slice_dist_rdata_o),
      .rdata_credit_i   (dist_slice_rdata_credit_i),
      .ack_valid_o      (slice_dist_ack_valid_o),
      .ack_o            (slice_dist_ack_o),
      .ack_credit_i     (dist_slice_ack_credit_i),
      .rsp_count_o      (rsp_count),
      .ack_count_o      (ack_count),
      .queue_count_i    (queue_count),
      .queue_pop_i      (bank_pop),
      .t5_valid_i       (tagpipe_data_valid_t5_i),
      .fill_starve_i    (fill_starve),
      .bubble_o         (data_ingress_bubble_req_o)
  );

endmodule
