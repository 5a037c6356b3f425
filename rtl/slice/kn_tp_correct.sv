// T3 corrections of the tag pipeline. The lookups made in T2 do not see the
// operations then in T3 and T4, so we correct them here against the commit
// records now in T4, T5 and T6: tag entries, pending ways, the MSHR,
// write-back and tracking answers, RMW locks, per-line order and the free
// resources.
module kn_tp_correct
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned RspCntW = $clog2(KN_RSP_FIFO_DEPTH) + 1
) (
    // Operation in T3 and its T2 results
    input kn_pipe_op_t                     op_i,
    input kn_replay_e                      last_cause_i,
    input kn_tp_entry_t [     KN_WAYS-1:0] entry_i,
    input logic         [     KN_WAYS-1:0] ce_i,
    input logic         [     KN_WAYS-1:0] ue_i,
    input logic         [     KN_WAYS-1:0] hit_i,
    input logic         [KN_TP_RRIP_W-1:0] rrip_i,
    input logic                            queue_match_i,
    input logic                            behind_older_i,
    input logic                            older_ahead_t4_i,
    input logic                            older_ahead_t5_i,

    // Same line and same set as the operations in T4, T5 and T6
    input logic same_line_t4_i,
    input logic same_line_t5_i,
    input logic same_set_t4_i,
    input logic same_set_t5_i,
    input logic same_set_t6_i,

    // Older operations
    input kn_tp_dec_t                   dec_t4_i,
    input kn_tp_entry_t [  KN_WAYS-1:0] entry_t4_i,
    input logic         [KN_MSHR_W-1:0] mshr_alloc_idx_t4_i,
    input kn_tp_dec_t                   dec_t5_i,
    input kn_tp_dec_t                   dec_t6_i,

    // MSHR answer of T2, free count of this cycle
    input logic                 mshr_hit_i,
    input logic [KN_MSHR_W-1:0] mshr_idx_i,
    input logic                 mshr_no_alloc_i,
    input logic                 mshr_wr_reserved_i,
    input logic                 mshr_merging_i,
    input logic [   KN_SEC_W:0] mshr_sec_count_i,
    input logic [  KN_WAYS-1:0] pending_ways_i,
    input logic [  KN_WAYS-1:0] rebuilt_i,
    input logic [  KN_WAYS-1:0] rebuilt_hit_i,
    input logic [  KN_MSHR_W:0] mshr_free_count_i,

    // Write-back and tracking answer of T2
    input logic               mem_wb_hit_i,
    input logic               mem_wb_fwd_i,
    input logic [KN_MTRK_W:0] mem_trk_free_count_i,
    input logic               mem_trk_hit_i,
    input logic [  KN_WB_W:0] mem_wb_free_count_i,

    // RMW locks of T2, response space of this cycle
    input logic [KN_WAYS-1:0] locked_i,
    input logic [RspCntW-1:0] rsp_free_i,
    input logic [RspCntW-1:0] ack_free_i,
    input logic               merge_wait_i,

    // Resource reservations for the oldest waiters, and the replay-queue
    // slot of the operation when it is replayed
    input logic [ KN_RSV_NUM-1:0]                  rsv_valid_i,
    input logic [ KN_RSV_NUM-1:0][KN_REPLAY_W-1:0] rsv_slot_i,
    input logic [KN_REPLAY_W-1:0]                  own_slot_i,

    // Ways off or being rewritten
    input logic [KN_WAYS-1:0] way_off_i,

    // Corrected view
    output kn_tp_entry_t [     KN_WAYS-1:0] entry_o,
    output logic         [     KN_WAYS-1:0] ce_o,
    output logic         [     KN_WAYS-1:0] ue_o,
    output logic         [     KN_WAYS-1:0] hit_o,
    output logic         [     KN_WAYS-1:0] pending_o,
    output logic         [     KN_WAYS-1:0] pending_t4_o,
    output logic         [     KN_WAYS-1:0] ue_lost_o,
    output logic         [KN_TP_RRIP_W-1:0] rrip_o,
    output logic                            mshr_hit_o,
    output logic         [   KN_MSHR_W-1:0] mshr_idx_o,
    output logic                            mshr_no_alloc_o,
    output logic                            mshr_wr_reserved_o,
    output logic                            mshr_merging_o,
    output logic         [      KN_SEC_W:0] sec_count_o,
    output logic                            wb_hit_o,
    output logic                            trk_hit_o,
    output logic                            fwd_o,
    output logic         [     KN_WAYS-1:0] locked_o,
    output logic                            order_replay_o,
    output logic                            mshr_avail_o,
    output logic                            wb_avail_o,
    output logic                            trk_avail_o,
    output logic                            rsp_avail_o,
    output logic                            ack_avail_o
);

  logic [KN_LINE_W-1:0] tag;

  assign tag = op_i.line >> SET_W;

  // Pending ways of T2 (with the allocation then in T4), corrected by the
  // allocation now in T4
  logic [KN_WAYS-1:0] pending;
  logic [KN_WAYS-1:0] pending_t4;

  always_comb begin
    pending_t4 = '0;
    if (same_set_t4_i && dec_t4_i.mshr_alloc && !dec_t4_i.alloc.no_alloc) begin
      pending_t4[dec_t4_i.alloc.way] = 1'b1;
    end
  end

  assign pending = pending_ways_i | pending_t4;

  // A fill invalidation checks only its own way, which it rewrites
  logic fill_inval;
  logic [KN_WAYS-1:0] checked;

  assign fill_inval = op_i.op == KN_OP_FILL_INVAL;

  always_comb begin
    checked = '1;
    if (fill_inval) begin
      checked = '0;
      checked[op_i.way] = 1'b1;
    end
  end

  // Tag entries: the write of T4, else the pending ways rebuilt in T2
  kn_tp_entry_t [KN_WAYS-1:0] entry;
  logic [KN_WAYS-1:0] ce;
  logic [KN_WAYS-1:0] ue;
  logic [KN_WAYS-1:0] hit;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry[way] = entry_i[way];
      ce[way] = ce_i[way] && checked[way];
      ue[way] = ue_i[way] && checked[way];
      hit[way] = hit_i[way];
      if (same_set_t4_i && dec_t4_i.tag_we[way]) begin
        entry[way] = entry_t4_i[way];
        ce[way] = 1'b0;
        ue[way] = 1'b0;
        hit[way] = entry[way].valid && (entry[way].tag == tag);
      end else if (rebuilt_i[way]) begin
        hit[way] = rebuilt_hit_i[way];
      end
      if (way_off_i[way]) begin
        entry[way] = '0;
        ce[way] = 1'b0;
        ue[way] = 1'b0;
        hit[way] = 1'b0;
      end
    end
  end

  logic [KN_WAYS-1:0] ue_lost;

  assign ue_lost = ue & ~pending;

  logic [KN_TP_RRIP_W-1:0] rrip;

  assign rrip = (same_set_t4_i && dec_t4_i.rrip_we) ? dec_t4_i.rrip : rrip_i;

  // MSHR answer corrected by the commits in T5 and then T4
  logic mshr_hit;
  logic [KN_MSHR_W-1:0] mshr_idx;
  logic mshr_no_alloc;
  logic mshr_wr_reserved;
  logic mshr_merging;
  logic [KN_SEC_W:0] sec_count;
  logic [KN_MSHR_W:0] mshr_free;

  always_comb begin
    mshr_hit = mshr_hit_i;
    mshr_idx = mshr_idx_i;
    mshr_no_alloc = mshr_no_alloc_i;
    mshr_wr_reserved = mshr_wr_reserved_i;
    mshr_merging = mshr_merging_i;
    sec_count = mshr_sec_count_i;
    if (same_line_t5_i && dec_t5_i.mshr_alloc) begin
      mshr_hit = 1'b1;
      mshr_idx = dec_t5_i.mshr_idx;
      mshr_no_alloc = dec_t5_i.alloc.no_alloc;
      mshr_wr_reserved = dec_t5_i.alloc.wr_reserved;
      mshr_merging = 1'b0;
      sec_count = 1;
    end else if (same_line_t5_i && dec_t5_i.mshr_append) begin
      sec_count = sec_count + 1'b1;
    end
    if (same_line_t4_i && dec_t4_i.mshr_alloc) begin
      mshr_hit = 1'b1;
      mshr_idx = mshr_alloc_idx_t4_i;
      mshr_no_alloc = dec_t4_i.alloc.no_alloc;
      mshr_wr_reserved = dec_t4_i.alloc.wr_reserved;
      mshr_merging = 1'b0;
      sec_count = 1;
    end else if (same_line_t4_i && dec_t4_i.mshr_append) begin
      sec_count = sec_count + 1'b1;
    end
    // The free count is read live in T3, so only the allocation in T4 is
    // still missing from it
    mshr_free = mshr_free_count_i - (KN_MSHR_W + 1)'(dec_t4_i.mshr_alloc);
  end

  // Write-back and tracking corrected by memory writes of T4 and T5 to the
  // line. A fresh entry is never forwarded from, so the miss waits for its B.
  logic wb_hit;
  logic trk_hit;
  logic fwd;
  logic [KN_WB_W:0] wb_free;
  logic [KN_MTRK_W:0] trk_free;
  logic new_write;

  assign new_write = (dec_t4_i.mem_alloc && (dec_t4_i.mem_line == op_i.line))
      || (dec_t5_i.mem_alloc && (dec_t5_i.mem_line == op_i.line));
  assign wb_hit = mem_wb_hit_i || new_write;
  assign trk_hit = mem_trk_hit_i || new_write;
  assign fwd = mem_wb_fwd_i && !new_write;
  assign wb_free = mem_wb_free_count_i - (KN_WB_W + 1)'(dec_t4_i.mem_alloc)
      - (KN_WB_W + 1)'(dec_t5_i.mem_alloc);
  assign trk_free = mem_trk_free_count_i - (KN_MTRK_W + 1)'(dec_t4_i.mem_alloc)
      - (KN_MTRK_W + 1)'(dec_t5_i.mem_alloc);

  // RMW locks of the issues in T4, T5 and T6
  logic [KN_WAYS-1:0] locked;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads only the issue fields of a commit record
  function automatic logic rmw_issue(input kn_tp_dec_t dec);
    return dec.data_valid && (dec.dop inside {KN_DOP_RMW, KN_DOP_ECC_FIX});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    locked = locked_i;
    if (same_set_t4_i && rmw_issue(dec_t4_i)) locked[dec_t4_i.way] = 1'b1;
    if (same_set_t5_i && rmw_issue(dec_t5_i)) locked[dec_t5_i.way] = 1'b1;
    if (same_set_t6_i && rmw_issue(dec_t6_i)) locked[dec_t6_i.way] = 1'b1;
  end

  // Per-line order: behind an older replay-queue entry, behind an older
  // operation replayed from T4 or T5, or ahead of an older replay in T1 or
  // T2. A replayed operation can re-enter ahead of older ones of its line,
  // and only their order decides which of them may commit.
  logic order_replay;

  assign order_replay = kn_op_by_line(
      op_i
  ) && (queue_match_i || behind_older_i || (same_line_t4_i && older_ahead_t4_i && dec_t4_i.replay)
        || (same_line_t5_i && older_ahead_t5_i && dec_t5_i.replay));

  // Resources, one entry of each kept for the oldest waiter
  function automatic logic reserved_for_other(input kn_rsv_e resource, input kn_replay_e own_cause);
    kn_replay_e cause;
    unique case (resource)
      KN_RSV_MSHR: cause = KN_RPL_MSHR_FULL;
      KN_RSV_WB: cause = KN_RPL_WB_FULL;
      default: cause = KN_RPL_MTRK_FULL;
    endcase
    return rsv_valid_i[resource]
        && !(op_i.replayed && (own_cause == cause) && (own_slot_i == rsv_slot_i[resource]));
  endfunction

  logic mshr_avail;
  logic wb_avail;
  logic trk_avail;
  logic rsp_avail;
  logic ack_avail;

  assign mshr_avail = mshr_free > (reserved_for_other(KN_RSV_MSHR, last_cause_i) ? 1 : 0);
  assign wb_avail = wb_free > (reserved_for_other(KN_RSV_WB, last_cause_i) ? 1 : 0);
  assign trk_avail = trk_free > (reserved_for_other(KN_RSV_MTRK, last_cause_i) ? 1 : 0);
  assign rsp_avail = !merge_wait_i && ((rsp_free_i - RspCntW'(dec_t4_i.rsp_reserve)) != '0);
  assign ack_avail = !merge_wait_i && ((ack_free_i - RspCntW'(dec_t4_i.ack_reserve)) != '0);

  assign entry_o = entry;
  assign ce_o = ce;
  assign ue_o = ue;
  assign hit_o = hit;
  assign pending_o = pending;
  assign pending_t4_o = pending_t4;
  assign ue_lost_o = ue_lost;
  assign rrip_o = rrip;
  assign mshr_hit_o = mshr_hit;
  assign mshr_idx_o = mshr_idx;
  assign mshr_no_alloc_o = mshr_no_alloc;
  assign mshr_wr_reserved_o = mshr_wr_reserved;
  assign mshr_merging_o = mshr_merging;
  assign sec_count_o = sec_count;
  assign wb_hit_o = wb_hit;
  assign trk_hit_o = trk_hit;
  assign fwd_o = fwd;
  assign locked_o = locked;
  assign order_replay_o = order_replay;
  assign mshr_avail_o = mshr_avail;
  assign wb_avail_o = wb_avail;
  assign trk_avail_o = trk_avail;
  assign rsp_avail_o = rsp_avail;
  assign ack_avail_o = ack_avail;

endmodule
