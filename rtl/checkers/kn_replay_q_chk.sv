// Bound checker of kn_replay_q: slot use, order against a push sequence
// number of its own, the bounded wait of the level wakes and the backstop
module kn_replay_q_chk
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    // Cycles from a wake to the pop, other ready entries and empty slots
    // included
    parameter int unsigned WAKE_BOUND = 32,
    // Pops of other entries that a ready entry sees before it is starved
    parameter int unsigned STARVE_PASSES = 16,
    // Cycles a queued entry may go without a wake before it is woken anyway
    parameter int unsigned BACKSTOP = 1024,
    localparam int unsigned Depth = KN_REPLAY_DEPTH,
    localparam int unsigned SlotW = KN_REPLAY_W,
    localparam int unsigned RspCntW = $clog2(KN_RSP_FIFO_DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          push_i,
    input kn_tp_replay_t                 push_entry_i,
    input logic                          pop_i,
    input logic                          out_valid_o,
    input logic                          lookup_by_line_t2_i,
    input logic          [KN_LINE_W-1:0] lookup_line_t2_i,
    input logic          [ KN_AGE_W-1:0] lookup_age_t2_i,
    input logic                          lookup_match_t2_o,

    input logic [KN_RSV_NUM-1:0]                  rsv_valid_o,
    input logic [KN_RSV_NUM-1:0][KN_REPLAY_W-1:0] rsv_slot_o,

    input logic [KN_MSHR_W:0] mshr_free_count_i,
    input logic [  KN_WB_W:0] mem_wb_free_count_i,
    input logic [KN_MTRK_W:0] mem_trk_free_count_i,
    input logic               filled_inc,
    input logic               filled_dec,
    input logic [KN_MSHR_W:0] filled_q,
    input logic [RspCntW-1:0] data_rsp_free_i,
    input logic [RspCntW-1:0] data_ack_free_i,
    input logic               data_merge_wait_i,

    input logic          [Depth-1:0]            valid_q,
    input logic          [Depth-1:0]            queued,
    input kn_tp_replay_t [Depth-1:0]            entry_q,
    input logic          [Depth-1:0]            select,
    input logic          [Depth-1:0]            new_slot,
    input logic                                 new_push,
    input logic                                 repush,
    input logic          [      3:0]            flight_valid_q,
    input logic          [      3:0][SlotW-1:0] flight_slot_q
);

  `include "kn_chk_prologue.svh"

  default disable iff (check_off);

  // Push sequence of first pushes. A new operation is younger than every
  // entry, so this order is the age order without wrap.
  longint unsigned push_count_q;
  longint unsigned seq_q[Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= 0;
    end else if (new_push) begin
      push_count_q <= push_count_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (new_slot[slot]) seq_q[slot] <= push_count_q;
    end
  end

  function automatic logic line_of(input int slot, input int other);
    return kn_op_by_line(entry_q[slot].op) && kn_op_by_line(entry_q[other].op) &&
        (entry_q[slot].op.line == entry_q[other].op.line);
  endfunction

  function automatic logic older_same_line(input int slot);
    logic found;
    found = 1'b0;
    for (int other = 0; other < Depth; other++) begin
      if (valid_q[other] && (seq_q[other] < seq_q[slot]) && line_of(slot, other)) found = 1'b1;
    end
    return found;
  endfunction

  // Readiness and starved flags of the queue, read by name because the bind
  // carries only the ports and the slot state
  logic [Depth-1:0] ready;
  logic [Depth-1:0] starved;

  assign ready   = kn_replay_q.ready;
  assign starved = kn_replay_q.starved_q;

  int selected;
  int flight_t2;
  int flight_t4;

  always_comb begin
    selected = 0;
    for (int slot = 0; slot < Depth; slot++) begin
      if (select[slot]) selected = slot;
    end
    flight_t2 = int'(flight_slot_q[1]);
    flight_t4 = int'(flight_slot_q[3]);
  end

  // Slots
  a_new_push_has_slot :
  assert property (new_push |-> new_slot != '0)
  else $error("replay pushed with no free slot");

  a_pop_offered :
  assert property (pop_i |-> out_valid_o)
  else $error("replay popped while none is offered");

  a_repush_same_op :
  assert property (repush |-> (push_entry_i.op.age == entry_q[flight_t4].op.age)
      && (push_entry_i.op.line == entry_q[flight_t4].op.line))
  else $error("operation pushed back into another operation's slot");

  a_lookup_is_flight_op :
  assert property (flight_valid_q[1] |-> lookup_age_t2_i == entry_q[flight_t2].op.age)
  else $error("T2 operation is not the replay popped two cycles before");

  a_filled_no_underflow :
  assert property (filled_dec && !filled_inc |-> filled_q != '0)
  else $error("MSHR with a good fill retired with no good fill counted");

  a_filled_in_range :
  assert property (32'(filled_q) <= KN_MSHRS)
  else $error("more filled MSHRs than MSHRs");

  // Order: the offered entry has no older entry of its line, queued or in
  // flight
  a_offer_oldest_of_line :
  assert property (out_valid_o |-> !older_same_line(selected))
  else $error("replay offered ahead of an older entry of its line");

  // A replayed operation in T2 matches exactly when an older entry of its
  // line is queued or in flight
  logic lookup_expect;

  always_comb begin
    lookup_expect = 1'b0;
    if (flight_valid_q[1] && lookup_by_line_t2_i) begin
      for (int other = 0; other < Depth; other++) begin
        if (valid_q[other] && (seq_q[other] < seq_q[flight_t2]) && kn_op_by_line(
                entry_q[other].op
            ) && (entry_q[other].op.line == lookup_line_t2_i)) begin
          lookup_expect = 1'b1;
        end
      end
    end
  end

  a_lookup_replayed :
  assert property (flight_valid_q[1] |-> lookup_match_t2_o == lookup_expect)
  else $error("T2 lookup of a replayed operation disagrees with the push order");

  // Reservations go to the oldest waiter, queued or in flight, that does not
  // leave T4 with a commit
  for (genvar resource = 0; resource < KN_RSV_NUM; resource++) begin : g_rsv
    kn_replay_e cause;
    logic found;
    longint unsigned best;
    int best_slot;

    assign cause = (resource == 0) ? KN_RPL_MSHR_FULL :
        ((resource == 1) ? KN_RPL_WB_FULL : KN_RPL_MTRK_FULL);

    always_comb begin
      found = 1'b0;
      best = 0;
      best_slot = 0;
      for (int slot = 0; slot < Depth; slot++) begin
        if (valid_q[slot] && !(flight_valid_q[3] && !repush && (flight_t4 == slot))
            && (entry_q[slot].cause == cause) && (!found || (seq_q[slot] < best))) begin
          found = 1'b1;
          best = seq_q[slot];
          best_slot = slot;
        end
      end
    end

    a_rsv_oldest :
    assert property ((rsv_valid_o[resource] == found)
        && (!found || (int'(rsv_slot_o[resource]) == best_slot)))
    else $error("resource %0d reserved for another waiter than the oldest", resource);
  end

  // Level wakes. A queued entry whose resource has more free entries than it
  // has older waiters, and that has no older entry of its line, is popped
  // within WAKE_BOUND cycles. For a full response FIFO the free entries are
  // the shown count of the kind the operation needs.
  logic [Depth-1:0] owed;
  int wait_q[Depth];

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      int older_waiters;
      int free_entries;
      older_waiters = 0;
      for (int other = 0; other < Depth; other++) begin
        if (valid_q[other] && (seq_q[other] < seq_q[slot])
            && (entry_q[other].cause == entry_q[slot].cause)) begin
          older_waiters++;
        end
      end
      unique case (entry_q[slot].cause)
        KN_RPL_MSHR_FULL: free_entries = int'(mshr_free_count_i);
        KN_RPL_WB_FULL: free_entries = int'(mem_wb_free_count_i);
        KN_RPL_MTRK_FULL: free_entries = int'(mem_trk_free_count_i);
        KN_RPL_RSP_FULL:
        free_entries = data_merge_wait_i ? 0 : ((entry_q[slot].op.op == KN_OP_READ)
            ? int'(data_rsp_free_i) : int'(data_ack_free_i));
        default: free_entries = 0;
      endcase
      owed[slot] = queued[slot] && (free_entries > older_waiters) && !older_same_line(slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Depth; slot++) wait_q[slot] <= 0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        wait_q[slot] <= (owed[slot] && !(pop_i && select[slot])) ? wait_q[slot] + 1 : 0;
      end
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_wake
    a_level_wake_bounded :
    assert property (wait_q[slot] <= WAKE_BOUND)
    else $error("replay slot %0d waits %0d cycles with its resource free", slot, wait_q[slot]);
  end

  // Backstop. Whatever its cause and whatever events it misses, an entry
  // spends at most BACKSTOP + WAKE_BOUND cycles in the queue from its push
  // to its pop, not counting the cycles in which an older entry of its line
  // holds it back.
  logic [Depth-1:0] pushed;
  int queued_wait_q[Depth];

  always_comb begin
    pushed = new_slot;
    if (repush) pushed[flight_t4] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Depth; slot++) queued_wait_q[slot] <= 0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (pushed[slot] || !queued[slot]) begin
          queued_wait_q[slot] <= 0;
        end else if (!older_same_line(slot) && !(pop_i && select[slot])) begin
          queued_wait_q[slot] <= queued_wait_q[slot] + 1;
        end
      end
    end
  end

  // The part of the backstop bound that the queue gives by itself, as the
  // formal harness proves it: from its push, an entry spends at most
  // BACKSTOP cycles queued in which it is neither offered, held back by an
  // older entry of its line, nor passed over for an older or a starved entry
  // that is offered. The pick allowance on top of it is the pick bound below
  // plus the offers that ingress leaves untaken, which the queue does not
  // bound.
  logic [Depth-1:0] skipped;
  int skipped_q[Depth];

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      skipped[slot] = !older_same_line(slot) && !(out_valid_o && select[slot]);
      if (out_valid_o && ((seq_q[selected] < seq_q[slot]) || starved[selected])) begin
        skipped[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Depth; slot++) skipped_q[slot] <= 0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (pushed[slot] || !queued[slot]) begin
          skipped_q[slot] <= 0;
        end else if (skipped[slot]) begin
          skipped_q[slot] <= skipped_q[slot] + 1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_backstop
    a_backstop_wake :
    assert property (skipped_q[slot] <= BACKSTOP)
    else
      $error(
          "replay slot %0d skipped for %0d cycles, over the backstop of %0d",
          slot,
          skipped_q[slot],
          BACKSTOP
      );

    a_backstop_bounded :
    assert property (queued_wait_q[slot] <= BACKSTOP + WAKE_BOUND)
    else
      $error(
          "replay slot %0d queued for %0d cycles, over the backstop of %0d",
          slot,
          queued_wait_q[slot],
          BACKSTOP
      );
  end

  // Pick bound. A ready entry is passed over by at most STARVE_PASSES pops
  // before it is starved and then by at most one pop of each older entry.
  localparam int unsigned PickBound = STARVE_PASSES + Depth - 1;

  int passed_q[Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Depth; slot++) passed_q[slot] <= 0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (!ready[slot] || (pop_i && select[slot])) begin
          passed_q[slot] <= 0;
        end else if (pop_i && out_valid_o) begin
          passed_q[slot] <= passed_q[slot] + 1;
        end
      end
    end
  end

  a_starved_ready :
  assert property ((starved & ~ready) == '0)
  else $error("replay slot starved while not ready");

  for (genvar slot = 0; slot < Depth; slot++) begin : g_pick
    a_pick_bounded :
    assert property (passed_q[slot] <= PickBound)
    else
      $error(
          "ready replay slot %0d passed over %0d times, over the bound of %0d",
          slot,
          passed_q[slot],
          PickBound
      );
  end

endmodule
