// Replay queue of the tag pipeline. An entry waits until it is woken and
// every older entry of its line has left, and the oldest ready entry is
// offered to ingress. A popped entry keeps its slot while it travels from the
// pick to T4, where it either commits and frees the slot or is pushed back
// into the same slot. Order is kept in matrices written at push, so no age is
// ever compared: a new operation is younger than every entry, and a replayed
// one keeps its row. Waits for an MSHR, a write-back or a tracking entry and
// for response FIFO space are levels taken from the free counts; the line and
// set causes are events. An entry that no wake reaches for BACKSTOP cycles is
// woken anyway, so a missed event costs a replay and never a hang. A ready
// entry that has been passed over STARVE_PASSES times is starved, and while
// any entry is starved only starved entries are offered, oldest first, so
// older entries that replay again and again cannot hold a younger one back.
module kn_replay_q
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned BACKSTOP = 1024,
    parameter int unsigned STARVE_PASSES = 16,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned CountW = $clog2(KN_REPLAY_DEPTH + 1),
    localparam int unsigned RspCntW = $clog2(KN_RSP_FIFO_DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Push from T4
    input logic          push_i,
    input kn_tp_replay_t push_entry_i,

    // Offer to ingress
    output logic        out_valid_o,
    output kn_pipe_op_t out_op_o,
    output kn_replay_e  out_cause_o,
    input  logic        pop_i,

    // Rule 2 lookup in T2: an older entry of the same line. The age is read
    // by the checker only, because order comes from the matrices.
    input  logic                 lookup_by_line_t2_i,
    input  logic [KN_LINE_W-1:0] lookup_line_t2_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ KN_AGE_W-1:0] lookup_age_t2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 lookup_match_t2_o,

    output logic [CountW-1:0] free_count_o,

    // Oldest waiter for each reservable resource, the slots of the popped
    // operations from the pick to T4 and the order of the slots
    output logic [     KN_RSV_NUM-1:0]                      rsv_valid_o,
    output logic [     KN_RSV_NUM-1:0][    KN_REPLAY_W-1:0] rsv_slot_o,
    output logic [    KN_REPLAY_W-1:0]                      pick_slot_o,
    output logic [                3:0][    KN_REPLAY_W-1:0] flight_slot_o,
    output logic [KN_REPLAY_DEPTH-1:0][KN_REPLAY_DEPTH-1:0] older_o,

    // Free entries at the start of the cycle, the MSHRs with the good merge of
    // this cycle
    input logic [KN_MSHR_W:0] mshr_free_count_i,
    input logic [  KN_WB_W:0] mem_wb_free_count_i,
    input logic [KN_MTRK_W:0] mem_trk_free_count_i,
    input logic [RspCntW-1:0] data_rsp_free_i,
    input logic [RspCntW-1:0] data_ack_free_i,
    input logic               data_merge_wait_i,

    // Wake events
    input logic                 mshr_retire_i,
    input logic [KN_LINE_W-1:0] mshr_retire_line_i,
    input logic                 mem_fill_i,
    input logic                 mem_fill_err_i,
    input logic                 data_merge_done_i,
    input logic                 data_merge_err_i,
    // A freed entry shows up in the free counts
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 mem_wb_freed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 mem_trk_freed_i,
    input logic [KN_LINE_W-1:0] mem_trk_freed_line_i,
    input logic                 data_rmw_done_i,
    input logic [    SET_W-1:0] data_rmw_done_set_i,
    input logic                 data_rsp_freed_i,

    // Backstop wakes since reset, wrapping
    output logic [31:0] backstop_count_o
);

  localparam int unsigned Depth = KN_REPLAY_DEPTH;
  localparam int unsigned SlotW = KN_REPLAY_W;
  localparam int unsigned HistoryDepth = 2;
  localparam int unsigned RankW = $clog2(Depth);
  localparam int unsigned AvailW = KN_MSHR_W + 2;
  localparam int unsigned BackstopW = $clog2(BACKSTOP);
  localparam int unsigned PassW = $clog2(STARVE_PASSES + 1);

  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotQueued = 2'd1,
    SlotFlight = 2'd2
  } slot_e;

  typedef struct packed {
    logic                 retire;
    logic [KN_LINE_W-1:0] retire_line;
    logic                 trk_freed;
    logic [KN_LINE_W-1:0] trk_line;
    logic                 rmw_done;
    logic [SET_W-1:0]     rmw_set;
    logic                 rsp_freed;
  } events_t;

  function automatic logic level_cause(input kn_replay_e cause);
    return cause inside {KN_RPL_MSHR_FULL, KN_RPL_WB_FULL, KN_RPL_MTRK_FULL};
  endfunction

  // A read waits for a line entry, a write or atomic for an acknowledgement
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic wants_line(input kn_pipe_op_t op);
    return op.op == KN_OP_READ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic same_resource(input kn_replay_e a, input kn_replay_e b);
    return level_cause(a) && (a == b);
  endfunction

  function automatic logic wakes(input events_t events, input kn_replay_e cause,
                                 input logic [KN_LINE_W-1:0] line);
    logic fired;
    unique case (cause)
      KN_RPL_SEC_FULL, KN_RPL_MSHR_MERGE, KN_RPL_NO_ALLOC_MSHR:
      fired = events.retire && (events.retire_line == line);
      KN_RPL_RSP_FULL: fired = events.rsp_freed;
      KN_RPL_RMW_LOCK: fired = events.rmw_done && (events.rmw_set == line[SET_W-1:0]);
      KN_RPL_SET_PENDING:
      fired = events.retire && (events.retire_line[SET_W-1:0] == line[SET_W-1:0]);
      KN_RPL_LINE_TRACKED: fired = events.trk_freed && (events.trk_line == line);
      KN_RPL_MON_BUSY: fired = events.retire;
      KN_RPL_MSHR_FULL, KN_RPL_WB_FULL, KN_RPL_MTRK_FULL: fired = 1'b0;
      default: fired = 1'b1;
    endcase
    return fired;
  endfunction

  // Events of this and the last cycles. The T2 lookup that chose the cause
  // saw the tables two cycles before the push, so an event since then is
  // taken at the push.
  events_t events_now;
  events_t [HistoryDepth-1:0] history_q;

  assign events_now = '{
          retire: mshr_retire_i,
          retire_line: mshr_retire_line_i,
          trk_freed: mem_trk_freed_i,
          trk_line: mem_trk_freed_line_i,
          rmw_done: data_rmw_done_i,
          rmw_set: data_rmw_done_set_i,
          rsp_freed: data_rsp_freed_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[HistoryDepth-2:0], events_now};
    end
  end

  // MSHRs whose fill is accepted good and whose merge has not ended: each
  // will be free within the retirement bound, so its waiter is woken now. A
  // failed entry frees only after its invalidation has been picked, so it
  // counts from its retirement alone, through the free count. The count that
  // T3 reads takes a good merge in its own cycle, so that merge leaves this
  // count in the same cycle and no entry is counted twice.
  logic [KN_MSHR_W:0] filled_q;
  logic [KN_MSHR_W:0] filled_open;
  logic filled_inc;
  logic filled_dec;

  assign filled_inc  = mem_fill_i && !mem_fill_err_i;
  assign filled_dec  = data_merge_done_i && !data_merge_err_i;
  assign filled_open = (filled_dec && (filled_q != '0)) ? filled_q - 1'b1 : filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (filled_inc != filled_dec) begin
      filled_q <= filled_inc ? filled_q + 1'b1 : filled_q - 1'b1;
    end
  end

  // Slots
  slot_e [Depth-1:0] state_q;
  logic [Depth-1:0] seen_q;
  kn_tp_replay_t [Depth-1:0] entry_q;
  // blocker_q[i][j]: entry j is older than entry i and has its line
  logic [Depth-1:0][Depth-1:0] blocker_q;
  // older_q[i][j]: entry j is older than entry i
  logic [Depth-1:0][Depth-1:0] older_q;

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] queued;
  logic [Depth-1:0] free;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      valid_q[slot] = state_q[slot] != SlotFree;
      queued[slot]  = state_q[slot] == SlotQueued;
      free[slot]    = state_q[slot] == SlotFree;
    end
  end

  // Popped slot on its way from the pick to T4
  logic [3:0] flight_valid_q;
  logic [3:0][SlotW-1:0] flight_slot_q;
  logic [SlotW-1:0] select_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_slot_q  <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[2:0], pop_i && out_valid_o};
      flight_slot_q  <= {flight_slot_q[2:0], select_slot};
    end
  end

  logic repush;
  logic new_push;
  logic [Depth-1:0] new_slot;
  logic [Depth-1:0] t4_slot;

  assign repush   = push_i && flight_valid_q[3];
  assign new_push = push_i && !flight_valid_q[3];
  assign new_slot = new_push ? (free & ~(free - 1'b1)) : '0;
  assign t4_slot  = flight_valid_q[3] ? (Depth'(1) << flight_slot_q[3]) : '0;

  // Levels: a waiter is woken while the free entries outnumber the older
  // waiters of its resource, queued or in flight. The response FIFO counts
  // are capped by the bank queues and can rise with no entry freed, so a
  // waiter for them is woken while the count of its kind is positive.
  logic [AvailW-1:0] mshr_avail;
  logic [Depth-1:0][RankW:0] rank;
  logic [Depth-1:0] level_up;
  logic [Depth-1:0] rsp_space;

  assign mshr_avail = AvailW'(mshr_free_count_i) + AvailW'(filled_open);

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      rsp_space[slot] = !data_merge_wait_i &&
          (wants_line(entry_q[slot].op) ? (data_rsp_free_i != '0) : (data_ack_free_i != '0));
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      rank[slot] = '0;
      for (int unsigned other = 0; other < Depth; other++) begin
        if (valid_q[other] && older_q[slot][other] && same_resource(
                entry_q[other].cause, entry_q[slot].cause
            )) begin
          rank[slot] = rank[slot] + 1'b1;
        end
      end
      unique case (entry_q[slot].cause)
        KN_RPL_MSHR_FULL: level_up[slot] = mshr_avail > AvailW'(rank[slot]);
        KN_RPL_WB_FULL: level_up[slot] = mem_wb_free_count_i > (KN_WB_W + 1)'(rank[slot]);
        KN_RPL_MTRK_FULL: level_up[slot] = mem_trk_free_count_i > (KN_MTRK_W + 1)'(rank[slot]);
        KN_RPL_RSP_FULL: level_up[slot] = rsp_space[slot];
        default: level_up[slot] = 1'b0;
      endcase
    end
  end

  // The level is registered to keep the free counts off the pick path. A
  // slot written in this cycle starts from a low level, because the level
  // computed now belongs to its previous entry.
  logic [Depth-1:0] level_q;
  logic [Depth-1:0] pushed;

  assign pushed = new_slot | (repush ? t4_slot : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_up & ~pushed;
    end
  end

  // Backstop. Every cycle that a queued entry spends without a wake is
  // counted from its push, and at BACKSTOP such cycles the entry is woken as
  // if its event had come.
  logic [Depth-1:0][BackstopW-1:0] unwoken_q;
  logic [Depth-1:0] backstop_wake;
  logic [31:0] backstop_count_q;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      backstop_wake[slot] = queued[slot] && !seen_q[slot] && !level_q[slot]
          && (unwoken_q[slot] == BackstopW'(BACKSTOP - 1));
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_backstop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unwoken_q[slot] <= '0;
      end else if (pushed[slot]) begin
        unwoken_q[slot] <= '0;
      end else if (queued[slot] && !seen_q[slot] && !level_q[slot]) begin
        unwoken_q[slot] <= unwoken_q[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backstop_count_q <= '0;
    end else if (backstop_wake != '0) begin
      backstop_count_q <= backstop_count_q + 32'($countones(backstop_wake));
    end
  end

  assign backstop_count_o = backstop_count_q;

  // Event wakes of queued entries
  logic [Depth-1:0] wake_now;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      wake_now[slot] = wakes(events_now, entry_q[slot].cause, entry_q[slot].op.line) ||
          backstop_wake[slot];
    end
  end

  // Selection: woken, not behind an older entry of its line, starved first,
  // oldest
  logic [Depth-1:0] ready;
  logic [Depth-1:0] pick_mask;
  logic [Depth-1:0] candidate;
  logic [Depth-1:0] oldest_ready;
  logic [Depth-1:0] select;
  logic [Depth-1:0] starved_q;
  logic starved_any_q;

  assign pick_mask = starved_any_q ? starved_q : '1;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      ready[slot] = queued[slot] && (seen_q[slot] || level_q[slot])
          && ((blocker_q[slot] & valid_q) == '0);
    end
    candidate = ready & pick_mask;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      oldest_ready[slot] = candidate[slot] && ((older_q[slot] & candidate) == '0);
    end
  end

  assign select = oldest_ready & ~(oldest_ready - 1'b1);

  always_comb begin
    out_op_o = '0;
    out_cause_o = KN_RPL_NONE;
    select_slot = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (select[slot]) begin
        out_op_o = entry_q[slot].op;
        out_cause_o = entry_q[slot].cause;
        select_slot = SlotW'(slot);
      end
    end
  end

  assign out_valid_o = select != '0;

  // Push
  logic [Depth-1:0] push_same_line;
  logic push_seen;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      push_same_line[slot] = kn_op_by_line(entry_q[slot].op) && kn_op_by_line(push_entry_i.op) &&
          (entry_q[slot].op.line == push_entry_i.op.line);
    end
  end

  always_comb begin
    push_seen = wakes(events_now, push_entry_i.cause, push_entry_i.op.line);
    for (int unsigned stage = 0; stage < HistoryDepth; stage++) begin
      push_seen = push_seen || wakes(history_q[stage], push_entry_i.cause, push_entry_i.op.line);
    end
  end

  logic [Depth-1:0] pop_slot;

  assign pop_slot = (pop_i && out_valid_o) ? select : '0;

  // Age limit. A ready entry counts the pops of other entries, and the count
  // restarts when it is popped or not ready. At STARVE_PASSES it is starved.
  // The flag is written from the readiness of the next cycle, so a starved
  // entry is always ready and the masked pick is never empty while one is
  // ready. A counting entry has no older entry of its line left, and none
  // can come, so only its wake decides that readiness. Older entries go first
  // among the starved ones too, and an entry popped while another is starved
  // needs STARVE_PASSES new passes, more than the other entries can give it,
  // before it can go ahead again.
  logic [Depth-1:0][PassW-1:0] passes_q;
  logic [Depth-1:0][PassW-1:0] passes_next;
  logic [Depth-1:0] passed_over;
  logic [Depth-1:0] starved_next;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      passed_over[slot] = ready[slot] && (pop_slot != '0) && !pop_slot[slot];
      if (!ready[slot] || pop_slot[slot]) begin
        passes_next[slot] = '0;
      end else if (passed_over[slot] && (passes_q[slot] != PassW'(STARVE_PASSES))) begin
        passes_next[slot] = passes_q[slot] + 1'b1;
      end else begin
        passes_next[slot] = passes_q[slot];
      end
      starved_next[slot] = (passes_next[slot] == PassW'(STARVE_PASSES))
          && (seen_q[slot] || wake_now[slot] || level_up[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q      <= '0;
      starved_q     <= '0;
      starved_any_q <= 1'b0;
    end else begin
      passes_q      <= passes_next;
      starved_q     <= starved_next;
      starved_any_q <= starved_next != '0;
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[slot] <= SlotFree;
      end else if (pushed[slot]) begin
        state_q[slot] <= SlotQueued;
      end else if (t4_slot[slot]) begin
        state_q[slot] <= SlotFree;
      end else if (pop_slot[slot]) begin
        state_q[slot] <= SlotFlight;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q[slot] <= 1'b0;
      end else if (pushed[slot]) begin
        seen_q[slot] <= push_seen;
      end else if (queued[slot] && !seen_q[slot]) begin
        seen_q[slot] <= wake_now[slot];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pushed[slot]) begin
        entry_q[slot] <= push_entry_i;
      end
    end

    // A new entry is younger than every occupied slot; a replayed one keeps
    // its row and column
    always_ff @(posedge clk_i) begin
      for (int unsigned other = 0; other < Depth; other++) begin
        if (new_slot[slot]) begin
          blocker_q[slot][other] <= valid_q[other] && push_same_line[other];
          older_q[slot][other]   <= valid_q[other];
        end else if (new_slot[other]) begin
          blocker_q[slot][other] <= 1'b0;
          older_q[slot][other]   <= 1'b0;
        end
      end
    end
  end

  // Rule 2 lookup. A new operation in T2 is younger than every entry, and a
  // replayed one reads its own row.
  logic [Depth-1:0] lookup_older;

  assign lookup_older = flight_valid_q[1] ? older_q[flight_slot_q[1]] : '1;

  always_comb begin
    lookup_match_t2_o = 1'b0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (valid_q[slot] && lookup_older[slot] && lookup_by_line_t2_i && kn_op_by_line(
              entry_q[slot].op
          ) && (entry_q[slot].op.line == lookup_line_t2_i)) begin
        lookup_match_t2_o = 1'b1;
      end
    end
  end

  assign free_count_o = CountW'(Depth) - CountW'($countones(queued));

  assign pick_slot_o = select_slot;
  assign flight_slot_o = flight_slot_q;
  assign older_o = older_q;

  // Oldest waiter per resource, queued or on its way back through the pipe.
  // An operation that leaves T4 without being pushed back has committed.
  logic [Depth-1:0] leaving;

  assign leaving = repush ? '0 : t4_slot;

  always_comb begin
    for (int unsigned resource = 0; resource < KN_RSV_NUM; resource++) begin
      logic [Depth-1:0] waiting;
      kn_replay_e cause;
      unique case (resource)
        0: cause = KN_RPL_MSHR_FULL;
        1: cause = KN_RPL_WB_FULL;
        default: cause = KN_RPL_MTRK_FULL;
      endcase
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        waiting[slot] = valid_q[slot] && !leaving[slot] && (entry_q[slot].cause == cause);
      end
      rsv_valid_o[resource] = waiting != '0;
      rsv_slot_o[resource]  = '0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (waiting[slot] && ((older_q[slot] & waiting) == '0)) begin
          rsv_slot_o[resource] = SlotW'(slot);
        end
      end
    end
  end

endmodule
