// Data array: four set-interleaved banks, read-modify-write with row locks,
// fill merge, victim reads and the response FIFO.
// Tag-pipe operations wait in a small in-order queue per bank, and one bank
// head is issued per cycle into a shared read stage (ECC check, responses,
// victim copies) and, for read-modify-writes, a modify and a write stage.
// Fills and the writes of those stages use the cycles a bank has free; a fill
// that waits too long asks ingress for an empty slot and takes its bank first.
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
  localparam int unsigned RspCountW = $clog2(KN_RSP_FIFO_DEPTH) + 1;
  localparam int unsigned GranBytes = KN_GRAN_W / 8;
  localparam int unsigned RowW = SET_W - KN_BANK_W;

  // Bank queues are throttled through empty pick slots from this occupancy
  // on. Seven more operations can reach one bank before the first empty slot
  // does, which the queue depth covers.
  localparam logic [QueueCountW-1:0] ThrottleLevel = QueueCountW'(2);

  // Row of an operation; set fields are KN_SET_W_MAX wide, and only the
  // slice's own set bits name a row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic row_match(
      input logic [KN_SET_W_MAX-1:0] set_a, input logic [KN_WAY_W-1:0] way_a,
      input logic [KN_SET_W_MAX-1:0] set_b, input logic [KN_WAY_W-1:0] way_b);
    return (set_a[SET_W-1:0] == set_b[SET_W-1:0]) && (way_a == way_b);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [KN_STRB_W-1:0] granule_strb(input logic [KN_GRANS-1:0] granules);
    logic [KN_STRB_W-1:0] strb;
    for (int unsigned g = 0; g < KN_GRANS; g++) begin
      strb[g*GranBytes+:GranBytes] = {GranBytes{granules[g]}};
    end
    return strb;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline registers shared by the banks

  logic rd_valid_q;
  kn_data_rd_t rd_q;
  logic mod_valid_q;
  kn_data_mod_t mod_q;
  logic wr_valid_q;
  kn_data_wr_t wr_q;
  logic full_valid_q;
  kn_data_full_t full_q;

  // Merge and fill queue
  logic merge_wdb_rd;
  logic [KN_WDB_W-1:0] merge_wdb_idx;
  logic merge_rsp_take;
  logic merge_ack_take;
  logic merge_rsp_valid;
  kn_rsp_data_t merge_rsp;
  logic merge_ack_valid;
  kn_rsp_ack_t merge_ack;
  logic [Slots-1:0] slot_bank;
  logic [Slots-1:0] slot_wb;
  logic [Slots-1:0] slot_starved;
  logic [Slots-1:0][SET_W-1:0] slot_set;
  logic [Slots-1:0][KN_WAY_W-1:0] slot_way;
  logic [SlotW-1:0] slot_head;
  logic fill_write;
  logic [SlotW-1:0] fill_write_idx;
  logic wb_send;
  logic [SlotW-1:0] wb_send_idx;
  logic [KN_DATA_W-1:0] fill_write_data;
  kn_wb_data_t wb_send_line;
  logic [SET_W-1:0] fill_write_set;
  logic [KN_WAY_W-1:0] fill_write_way;
  logic fill_starve;

  // ---------------------------------------------------------------------------
  // Bank queues and arrays

  logic [Banks-1:0] bank_push;
  logic [Banks-1:0] bank_pop;
  logic [Banks-1:0] head_valid;
  kn_data_op_t [Banks-1:0] head_op;
  logic [Banks-1:0][QueueCountW-1:0] queue_count;
  logic [Banks-1:0][KN_WAYS-1:0] queue_lock_ways;
  logic [Banks-1:0][Slots-1:0] fill_conflict;
  logic [Banks-1:0] bank_access;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0][RowW-1:0] bank_row;
  logic [Banks-1:0][KN_WAY_W-1:0] bank_way;
  logic [Banks-1:0][KN_ROW_W-1:0] bank_wdata;
  logic [Banks-1:0][KN_ROW_W-1:0] bank_rdata;
  logic [KN_BANK_W-1:0] t5_bank;

  assign t5_bank = tagpipe_data_op_t5_i.set[KN_BANK_W-1:0];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_push[b] = tagpipe_data_valid_t5_i && (tagpipe_data_op_t5_i.dop != KN_DOP_NONE)
        && (t5_bank == KN_BANK_W'(b));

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
        .row_i          (bank_row[b]),
        .way_i          (bank_way[b]),
        .wdata_i        (bank_wdata[b]),
        .rdata_o        (bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // RMW row locks seen in T2: queued, in flight, and the operation in T5 that
  // enters its queue at the end of this cycle

  logic t5_rmw;

  assign t5_rmw = tagpipe_data_valid_t5_i && ((tagpipe_data_op_t5_i.dop == KN_DOP_RMW)
      || (tagpipe_data_op_t5_i.dop == KN_DOP_ECC_FIX));

  always_comb begin
    data_tagpipe_locked_ways_t2_o = queue_lock_ways[tagpipe_data_set_t2_i[KN_BANK_W-1:0]];
    if (t5_rmw && (tagpipe_data_op_t5_i.set[SET_W-1:0] == tagpipe_data_set_t2_i)) begin
      data_tagpipe_locked_ways_t2_o[tagpipe_data_op_t5_i.way] = 1'b1;
    end
    if (rd_valid_q && rd_q.rmw && (rd_q.op.set[SET_W-1:0] == tagpipe_data_set_t2_i)) begin
      data_tagpipe_locked_ways_t2_o[rd_q.op.way] = 1'b1;
    end
    if (mod_valid_q && (mod_q.op.set[SET_W-1:0] == tagpipe_data_set_t2_i)) begin
      data_tagpipe_locked_ways_t2_o[mod_q.op.way] = 1'b1;
    end
    if (wr_valid_q && (wr_q.set[SET_W-1:0] == tagpipe_data_set_t2_i)) begin
      data_tagpipe_locked_ways_t2_o[wr_q.way] = 1'b1;
    end
  end

  assign data_tagpipe_rmw_done_o = wr_valid_q;
  assign data_tagpipe_rmw_done_set_o = wr_q.set[SET_W-1:0];

  // Rows whose RMW write is still ahead
  logic rd_lock;

  assign rd_lock = rd_valid_q && rd_q.rmw;

  function automatic logic pipe_locked(
      input logic [KN_SET_W_MAX-1:0] set, input logic [KN_WAY_W-1:0] way, input logic rd_lock_now,
      input logic [KN_SET_W_MAX-1:0] rd_set, input logic [KN_WAY_W-1:0] rd_way,
      input logic mod_lock_now, input logic [KN_SET_W_MAX-1:0] mod_set,
      input logic [KN_WAY_W-1:0] mod_way, input logic wr_lock_now,
      input logic [KN_SET_W_MAX-1:0] wr_set, input logic [KN_WAY_W-1:0] wr_way);
    return (rd_lock_now && row_match(rd_set, rd_way, set, way)) ||
        (mod_lock_now && row_match(mod_set, mod_way, set, way)) ||
        (wr_lock_now && row_match(wr_set, wr_way, set, way));
  endfunction

  // ---------------------------------------------------------------------------
  // Bank heads

  logic [Banks-1:0] victim_done_q;
  logic [Banks-1:0] victim_phase;
  kn_dop_e [Banks-1:0] head_dop;
  logic [Banks-1:0] uses_read;
  logic [Banks-1:0] uses_wdb;
  logic [Banks-1:0] uses_wb;
  logic [Banks-1:0] late_write;
  logic [Banks-1:0] row_locked;
  logic [Banks-1:0] busy_now;
  logic [Banks-1:0] busy_next;
  logic [Banks-1:0] fill_prio;
  logic [Banks-1:0] eligible;
  logic [Banks-1:0] issue_gnt;
  logic fill_wb_hold;

  assign fill_wb_hold = |slot_wb;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      busy_now[b] = (wr_valid_q && (wr_q.bank == KN_BANK_W'(b)))
          || (full_valid_q && (full_q.bank == KN_BANK_W'(b)));
      busy_next[b] = mod_valid_q && (mod_q.bank == KN_BANK_W'(b));
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      victim_phase[b] = head_op[b].victim && !victim_done_q[b] && (head_op[b].dop != KN_DOP_VICTIM);
      head_dop[b] = victim_phase[b] ? KN_DOP_VICTIM : head_op[b].dop;
      uses_read[b] = 1'b0;
      uses_wdb[b] = 1'b0;
      uses_wb[b] = 1'b0;
      late_write[b] = 1'b0;
      unique case (head_dop[b])
        KN_DOP_READ: uses_read[b] = !head_op[b].fix_tag;
        KN_DOP_SCRUB, KN_DOP_ECC_FIX: uses_read[b] = 1'b1;
        KN_DOP_VICTIM, KN_DOP_CLEAN: begin
          uses_read[b] = 1'b1;
          uses_wb[b]   = 1'b1;
        end
        KN_DOP_RMW: begin
          uses_read[b] = 1'b1;
          uses_wdb[b]  = 1'b1;
        end
        KN_DOP_WRITE_FULL: begin
          uses_wdb[b]   = 1'b1;
          late_write[b] = 1'b1;
        end
        KN_DOP_WRITE_AROUND: begin
          uses_wdb[b] = 1'b1;
          uses_wb[b]  = 1'b1;
        end
        default: ;
      endcase
      row_locked[b] = (uses_read[b] || late_write[b]) && pipe_locked(
        head_op[b].set,
        head_op[b].way,
        rd_lock,
        rd_q.op.set,
        rd_q.op.way,
        mod_valid_q,
        mod_q.op.set,
        mod_q.op.way,
        wr_valid_q,
        wr_q.set,
        wr_q.way
      );
      eligible[b] = head_valid[b] && !row_locked[b]
          && !((uses_read[b] || late_write[b]) && fill_prio[b])
          && !(uses_read[b] && busy_now[b])
          && !(late_write[b] && busy_next[b])
          && !(uses_wdb[b] && merge_wdb_rd)
          && !(uses_wb[b] && fill_wb_hold);
    end
  end

  kn_rr_arb #(
      .N(Banks)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (eligible),
      .gnt_o   (issue_gnt),
      .accept_i(|eligible)
  );

  logic issue;
  logic [KN_BANK_W-1:0] issue_bank;
  kn_data_op_t issue_op;
  kn_dop_e issue_dop;
  logic issue_victim;

  always_comb begin
    issue_bank = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (issue_gnt[b]) begin
        issue_bank = KN_BANK_W'(b);
      end
    end
  end

  assign issue = |issue_gnt;
  assign issue_op = head_op[issue_bank];
  assign issue_dop = head_dop[issue_bank];
  assign issue_victim = victim_phase[issue_bank];
  assign bank_pop = issue_gnt & ~victim_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (issue_gnt[b]) begin
          victim_done_q[b] <= victim_phase[b];
        end
      end
    end
  end

  // Write-data buffer port: the merge first, then the issued head. A line is
  // released in the cycle it is read for the last time.
  assign data_ingress_wdb_rd_o = merge_wdb_rd || (issue && uses_wdb[issue_bank]);
  assign data_ingress_wdb_rd_idx_o = merge_wdb_rd ? merge_wdb_idx : issue_op.wdb_idx;
  assign data_ingress_wdb_free_o = data_ingress_wdb_rd_o;
  assign data_ingress_wdb_free_idx_o = data_ingress_wdb_rd_idx_o;

  // ---------------------------------------------------------------------------
  // Fill writes: the oldest fill whose bank is free and whose row has no older
  // access pending. A starved fill takes its bank ahead of the bank's queue.

  logic [Slots-1:0] slot_row_ok;
  logic [Slots-1:0] slot_starved_ok;
  logic starved_any;
  logic [SlotW-1:0] starved_idx;
  logic free_any;
  logic [SlotW-1:0] free_idx;
  logic [Banks-1:0] bank_read;

  assign bank_read = issue_gnt & uses_read;

  logic [Slots-1:0][KN_BANK_W-1:0] slot_bank_idx;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      logic [KN_SET_W_MAX-1:0] set_ext;
      slot_bank_idx[i] = slot_set[i][KN_BANK_W-1:0];
      set_ext = '0;
      set_ext[SET_W-1:0] = slot_set[i];
      slot_row_ok[i] = !fill_conflict[slot_bank_idx[i]][i] && !pipe_locked(
        set_ext,
        slot_way[i],
        rd_lock,
        rd_q.op.set,
        rd_q.op.way,
        mod_valid_q,
        mod_q.op.set,
        mod_q.op.way,
        wr_valid_q,
        wr_q.set,
        wr_q.way
      );
      slot_starved_ok[i] = slot_bank[i] && slot_starved[i] && slot_row_ok[i];
    end
  end

  // The starved choice depends on registered state only, since it steers the
  // issue of the bank heads. Its bank issues nothing new, so the writes still
  // in flight to the bank drain within three cycles and the fill goes.
  always_comb begin
    starved_any = 1'b0;
    starved_idx = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head + SlotW'(k);
      if (slot_starved_ok[i] && !starved_any) begin
        starved_any = 1'b1;
        starved_idx = i;
      end
    end
  end

  // Oldest first, from the queue head
  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head + SlotW'(k);
      if (slot_bank[i] && slot_row_ok[i] && !busy_now[slot_bank_idx[i]]
          && !bank_read[slot_bank_idx[i]] && !free_any) begin
        free_any = 1'b1;
        free_idx = i;
      end
    end
  end

  always_comb begin
    fill_prio = '0;
    if (starved_any) begin
      fill_prio[slot_set[starved_idx][KN_BANK_W-1:0]] = 1'b1;
    end
  end

  assign fill_write = starved_any ? !busy_now[slot_bank_idx[starved_idx]] : free_any;
  assign fill_write_idx = starved_any ? starved_idx : free_idx;
  assign fill_write_set = slot_set[fill_write_idx];
  assign fill_write_way = slot_way[fill_write_idx];

  // ---------------------------------------------------------------------------
  // Row encoders of the three write sources and error injection

  logic [KN_ROW_W-1:0] rmw_row;
  logic [KN_ROW_W-1:0] full_row;
  logic [KN_ROW_W-1:0] fill_row;
  logic inject_armed_q;
  logic inject_double_q;
  logic [9:0] inject_bit0_q;
  logic [9:0] inject_bit1_q;
  logic [KN_ROW_W-1:0] inject_mask;
  logic inject_rmw;
  logic inject_full;
  logic inject_fill;
  logic inject_apply;
  logic inject_taken_q;
  logic inject_done_q;

  kn_data_row_enc u_rmw_enc (
      .data_i  (wr_q.data),
      .poison_i(wr_q.poison),
      .row_o   (rmw_row)
  );

  kn_data_row_enc u_full_enc (
      .data_i  (ingress_data_wdb_rd_data_i.data),
      .poison_i('0),
      .row_o   (full_row)
  );

  kn_data_row_enc u_fill_enc (
      .data_i  (fill_write_data),
      .poison_i('0),
      .row_o   (fill_row)
  );

  always_comb begin
    inject_mask = '0;
    if (32'(inject_bit0_q) < KN_ROW_W) begin
      inject_mask[inject_bit0_q] = 1'b1;
    end
    if (inject_double_q && (32'(inject_bit1_q) < KN_ROW_W)) begin
      inject_mask[inject_bit1_q] = 1'b1;
    end
  end

  assign inject_rmw   = inject_armed_q && wr_valid_q;
  assign inject_full  = inject_armed_q && !wr_valid_q && full_valid_q;
  assign inject_fill  = inject_armed_q && !wr_valid_q && !full_valid_q && fill_write;

  assign inject_apply = inject_rmw || inject_full || inject_fill;

  // The CSR holds its request until it has seen the done pulse, so a flip
  // already applied must not arm again from that same request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q <= 1'b0;
      inject_taken_q <= 1'b0;
      inject_done_q  <= 1'b0;
    end else begin
      inject_done_q  <= inject_apply;
      inject_taken_q <= csr_inject_i && (inject_taken_q || inject_apply);
      if (inject_apply) begin
        inject_armed_q <= 1'b0;
      end else if (csr_inject_i && !csr_inject_cfg_i.tag && !inject_taken_q) begin
        inject_armed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_inject_i && !csr_inject_cfg_i.tag) begin
      inject_double_q <= csr_inject_cfg_i.double_bit;
      inject_bit0_q   <= csr_inject_cfg_i.bit0;
      inject_bit1_q   <= csr_inject_cfg_i.bit1;
    end
  end

  assign data_csr_inject_done_o = inject_done_q;

  // ---------------------------------------------------------------------------
  // Bank ports: RMW write, full-line write, issued read, fill write

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_access[b] = 1'b0;
      bank_write[b] = 1'b0;
      bank_row[b] = head_op[b].set[SET_W-1:KN_BANK_W];
      bank_way[b] = head_op[b].way;
      bank_wdata[b] = fill_row ^ (inject_fill ? inject_mask : '0);
      if (wr_valid_q && (wr_q.bank == KN_BANK_W'(b))) begin
        bank_access[b] = 1'b1;
        bank_write[b] = 1'b1;
        bank_row[b] = wr_q.set[SET_W-1:KN_BANK_W];
        bank_way[b] = wr_q.way;
        bank_wdata[b] = rmw_row ^ (inject_rmw ? inject_mask : '0);
      end else if (full_valid_q && (full_q.bank == KN_BANK_W'(b))) begin
        bank_access[b] = 1'b1;
        bank_write[b] = 1'b1;
        bank_row[b] = full_q.set[SET_W-1:KN_BANK_W];
        bank_way[b] = full_q.way;
        bank_wdata[b] = full_row ^ (inject_full ? inject_mask : '0);
      end else if (bank_read[b]) begin
        bank_access[b] = 1'b1;
      end else if (fill_write && (fill_write_set[KN_BANK_W-1:0] == KN_BANK_W'(b))) begin
        bank_access[b] = 1'b1;
        bank_write[b] = 1'b1;
        bank_row[b] = fill_write_set[SET_W-1:KN_BANK_W];
        bank_way[b] = fill_write_way;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue into the read stage or the full-line write

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      full_valid_q <= 1'b0;
    end else begin
      rd_valid_q   <= issue && (uses_read[issue_bank] || (issue_dop == KN_DOP_WRITE_AROUND)
          || ((issue_dop == KN_DOP_READ) && issue_op.fix_tag));
      full_valid_q <= issue && (issue_dop == KN_DOP_WRITE_FULL);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_q.op <= issue_op;
      rd_q.dop <= issue_dop;
      rd_q.bank <= issue_bank;
      rd_q.rmw <= !issue_victim && ((issue_dop == KN_DOP_RMW) || (issue_dop == KN_DOP_ECC_FIX));
      full_q.bank <= issue_bank;
      full_q.set <= issue_op.set;
      full_q.way <= issue_op.way;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage: ECC check and correction, answers, victim copies

  logic [KN_DATA_W-1:0] rd_data;
  logic [KN_GRANS-1:0] rd_single;
  logic [KN_GRANS-1:0] rd_double;
  logic rd_checked;
  logic rd_any_single;
  logic rd_any_double;
  logic rd_atomic;
  logic [KN_GRANS-1:0] rd_touched;
  logic [KN_GRANS-1:0] rd_covered;
  logic [$clog2(KN_GRANS)-1:0] rd_amo_gran;
  logic [KN_GRAN_W-1:0] rd_amo_old;

  kn_data_row_dec u_dec (
      .row_i   (bank_rdata[rd_q.bank]),
      .data_o  (rd_data),
      .single_o(rd_single),
      .double_o(rd_double)
  );

  // A read whose set lost a tag to an uncorrectable error reads no row and
  // gets SLVERR
  assign rd_checked = rd_valid_q && (rd_q.dop != KN_DOP_WRITE_AROUND) && !rd_q.op.fix_tag;
  assign rd_any_single = rd_checked && (rd_single != '0);
  assign rd_any_double = rd_checked && (rd_double != '0);
  assign rd_atomic = rd_q.op.amo.op != KN_AMO_NONE;

  always_comb begin
    for (int unsigned g = 0; g < KN_GRANS; g++) begin
      rd_touched[g] = |ingress_data_wdb_rd_data_i.strb[g*GranBytes+:GranBytes];
      rd_covered[g] = &ingress_data_wdb_rd_data_i.strb[g*GranBytes+:GranBytes];
    end
  end

  // Old value of an atomic, zero-extended for 32-bit operands
  assign rd_amo_gran = rd_q.op.amo.offset[KN_OFFS_W-1:3];
  always_comb begin
    rd_amo_old = rd_data[rd_amo_gran*KN_GRAN_W+:KN_GRAN_W];
    if (!rd_q.op.amo.dw) begin
      rd_amo_old = rd_q.op.amo.offset[2] ? {32'd0, rd_amo_old[63:32]} : {32'd0, rd_amo_old[31:0]};
    end
  end

  // Read answer
  logic rd_rsp_valid;
  kn_rsp_data_t rd_rsp;

  assign rd_rsp_valid = rd_valid_q && (rd_q.dop == KN_DOP_READ);
  assign rd_rsp.port = rd_q.op.port;
  assign rd_rsp.slot = rd_q.op.tag[KN_ROB_W-1:0];
  assign rd_rsp.resp = (rd_any_double || rd_q.op.fix_tag) ? KN_RESP_SLVERR
      : rd_q.op.excl_ok ? KN_RESP_EXOKAY : KN_RESP_OKAY;
  assign rd_rsp.data = rd_q.op.fix_tag ? '0 : rd_data;

  // Late acknowledgement of a partial write hit or an atomic hit
  logic rd_ack_valid;
  kn_rsp_ack_t rd_ack;

  always_comb begin
    rd_ack_valid = rd_valid_q && rd_q.rmw && (rd_q.dop == KN_DOP_RMW)
        && (rd_atomic || rd_q.op.ack_late);
    rd_ack.port = rd_q.op.port;
    rd_ack.idx = rd_q.op.tag[KN_WTRK_W-1:0];
    rd_ack.amo_data = '0;
    if (rd_atomic) begin
      rd_ack.resp = rd_double[rd_amo_gran] ? KN_RESP_SLVERR : KN_RESP_OKAY;
      rd_ack.amo_data = rd_double[rd_amo_gran] ? '0 : rd_amo_old;
    end else if ((rd_double & rd_touched & ~rd_covered) != '0) begin
      rd_ack.resp = KN_RESP_SLVERR;
    end else begin
      rd_ack.resp = rd_q.op.excl_ok ? KN_RESP_EXOKAY : KN_RESP_OKAY;
    end
  end

  // Victim, clean and write-around copies, or a no-allocate merge
  logic wb_valid_q;
  kn_wb_data_t wb_q;
  logic rd_wb;

  assign rd_wb = rd_valid_q && ((rd_q.dop == KN_DOP_VICTIM) || (rd_q.dop == KN_DOP_CLEAN)
      || (rd_q.dop == KN_DOP_WRITE_AROUND));

  always_comb begin
    wb_send = 1'b0;
    wb_send_idx = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head + SlotW'(k);
      if (slot_wb[i] && !rd_wb && !wb_send) begin
        wb_send = 1'b1;
        wb_send_idx = i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= rd_wb || wb_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_wb) begin
      wb_q.wb_idx <= rd_q.op.wb_idx;
      if (rd_q.dop == KN_DOP_WRITE_AROUND) begin
        wb_q.data <= ingress_data_wdb_rd_data_i.data;
        wb_q.strb <= ingress_data_wdb_rd_data_i.strb;
      end else begin
        wb_q.data <= rd_data;
        wb_q.strb <= ~granule_strb(rd_double);
      end
    end else if (wb_send) begin
      wb_q.wb_idx <= wb_send_line.wb_idx;
      wb_q.data   <= wb_send_line.data;
      wb_q.strb   <= wb_send_line.strb;
    end
  end

  assign data_mem_wb_valid_o = wb_valid_q;
  assign data_mem_wb_o = wb_q;

  // Error events and correction requests. An event or a request that finds
  // its FIFO full is dropped; the scrubber finds the row again.
  logic err_push;
  logic err_full;
  logic err_empty;
  kn_err_t err_event;
  logic fix_push;
  logic fix_full;
  logic fix_empty;
  kn_data_fix_t fix_request;
  kn_data_fix_t fix_head;

  always_comb begin
    err_event.kind = rd_any_double ? KN_ERR_DATA_UE : KN_ERR_DATA_CE;
    err_event.set = rd_q.op.set;
    err_event.way = rd_q.op.way;
    err_event.line = '0;
    err_event.granule = '0;
    for (int g = KN_GRANS - 1; g >= 0; g--) begin
      if (rd_single[g] || rd_double[g]) err_event.granule = 3'(g);
    end
    err_event.scrub = (rd_q.dop == KN_DOP_SCRUB);
    err_event.resp  = rd_any_double ? KN_RESP_SLVERR : KN_RESP_OKAY;
  end

  // The correction's own reread found what its request already reported
  assign err_push = (rd_any_single || rd_any_double) && (rd_q.dop != KN_DOP_ECC_FIX) && !err_full;

  /* verilator lint_off PINCONNECTEMPTY */
  kn_fifo #(
      .WIDTH($bits(kn_err_t)),
      .DEPTH(4)
  ) u_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (err_push),
      .data_i (err_event),
      .full_o (err_full),
      .pop_i  (err_data_ready_i && !err_empty),
      .data_o (data_err_o),
      .empty_o(err_empty),
      .count_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign data_err_valid_o = !err_empty;

  assign fix_request.set = rd_q.op.set;
  assign fix_request.way = rd_q.op.way;
  assign fix_push = rd_any_single && !fix_full && ((rd_q.dop == KN_DOP_READ)
      || (rd_q.dop == KN_DOP_CLEAN) || (rd_q.dop == KN_DOP_SCRUB));

  /* verilator lint_off PINCONNECTEMPTY */
  kn_fifo #(
      .WIDTH($bits(kn_data_fix_t)),
      .DEPTH(2)
  ) u_fix_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fix_push),
      .data_i (fix_request),
      .full_o (fix_full),
      .pop_i  (ingress_data_fix_ready_i && !fix_empty),
      .data_o (fix_head),
      .empty_o(fix_empty),
      .count_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign data_ingress_fix_valid_o = !fix_empty;
  assign data_ingress_fix_set_o   = fix_head.set;
  assign data_ingress_fix_way_o   = fix_head.way;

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
      mod_q.wdata <= ingress_data_wdb_rd_data_i;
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

  logic rsp_avail;
  logic ack_avail;
  logic [RspCountW-1:0] rsp_free_q;
  logic [RspCountW-1:0] ack_free_q;

  // The tag pipe decided in T3 on last cycle's free count, so unless the
  // merge was already waiting (then T3 reserves nothing) it leaves one entry
  // for the reservation that may come with the next T4
  assign rsp_avail = rsp_free_q > (RspCountW'(tagpipe_data_rsp_reserve_t4_i)
      + RspCountW'(!data_tagpipe_merge_wait_o));
  assign ack_avail = ack_free_q > (RspCountW'(tagpipe_data_ack_reserve_t4_i)
      + RspCountW'(!data_tagpipe_merge_wait_o));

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
      .rsp_avail_i      (rsp_avail),
      .ack_avail_i      (ack_avail),
      .rsp_take_o       (merge_rsp_take),
      .ack_take_o       (merge_ack_take),
      .wait_o           (data_tagpipe_merge_wait_o),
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
  // Response FIFOs and their reservations

  logic rsp_sent;
  logic ack_sent;
  logic rsp_freed_q;

  /* verilator lint_off PINCONNECTEMPTY */
  kn_rsp_fifo #(
      .WIDTH  ($bits(kn_rsp_data_t)),
      .NUM_IN (2),
      .DEPTH  (KN_RSP_FIFO_DEPTH),
      .CREDITS(KN_RSP_BUF_DEPTH)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     ({merge_rsp_valid, rd_rsp_valid}),
      .push_port_i({merge_rsp.port, rd_rsp.port}),
      .push_data_i({merge_rsp, rd_rsp}),
      .credit_i   (dist_slice_rdata_credit_i),
      .valid_o    (slice_dist_rdata_valid_o),
      .data_o     (slice_dist_rdata_o),
      .sent_o     (rsp_sent),
      .count_o    ()
  );

  kn_rsp_fifo #(
      .WIDTH  ($bits(kn_rsp_ack_t)),
      .NUM_IN (3),
      .DEPTH  (KN_RSP_FIFO_DEPTH),
      .CREDITS(KN_RSP_BUF_DEPTH)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     ({merge_ack_valid, rd_ack_valid, tagpipe_data_ack_t4_i}),
      .push_port_i({merge_ack.port, rd_ack.port, tagpipe_data_ack_info_t4_i.port}),
      .push_data_i({merge_ack, rd_ack, tagpipe_data_ack_info_t4_i}),
      .credit_i   (dist_slice_ack_credit_i),
      .valid_o    (slice_dist_ack_valid_o),
      .data_o     (slice_dist_ack_o),
      .sent_o     (ack_sent),
      .count_o    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Free entries not reserved. A T4 write acknowledgement arrives with its
  // own reservation in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_free_q  <= RspCountW'(KN_RSP_FIFO_DEPTH);
      ack_free_q  <= RspCountW'(KN_RSP_FIFO_DEPTH);
      rsp_freed_q <= 1'b0;
    end else begin
      rsp_free_q <= rsp_free_q - RspCountW'(tagpipe_data_rsp_reserve_t4_i)
          - RspCountW'(merge_rsp_take) + RspCountW'(rsp_sent);
      ack_free_q <= ack_free_q - RspCountW'(tagpipe_data_ack_reserve_t4_i)
          - RspCountW'(merge_ack_take) + RspCountW'(ack_sent);
      rsp_freed_q <= rsp_sent || ack_sent;
    end
  end

  assign data_tagpipe_rsp_free_o  = rsp_free_q;
  assign data_tagpipe_ack_free_o  = ack_free_q;
  assign data_tagpipe_rsp_freed_o = rsp_freed_q;

  // ---------------------------------------------------------------------------
  // Empty pick slots for a starved fill and for a filling bank queue

  logic bubble_q;
  logic queue_high;

  always_comb begin
    queue_high = 1'b0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (queue_count[b] >= ThrottleLevel) begin
        queue_high = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_q <= 1'b0;
    end else begin
      bubble_q <= fill_starve || queue_high;
    end
  end

  assign data_ingress_bubble_req_o = bubble_q;

endmodule
