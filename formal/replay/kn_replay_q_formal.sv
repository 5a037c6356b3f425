// Formal harness of the replay queue
//
// The harness plays T4, which pushes new and replayed operations, ingress,
// which pops what the queue offers, and the tables and units that send the
// free counts and wake events, all free within the replay rules. KN_BACKSTOP
// and KN_PICK select the properties, KN_INVARIANTS and KN_PICK_INVARIANTS add
// the invariants that their induction needs, and KN_COVER the cover points.
module kn_replay_q_formal
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned BACKSTOP = 1024,
    parameter int unsigned STARVE_PASSES = 16
) (
    input logic clk_i,

    // T4
    input logic          push_i,
    input kn_tp_replay_t push_entry_i,

    // Ingress
    input logic pop_i,

    // Free counts
    input logic [KN_MSHR_W:0] mshr_free_i,
    input logic [  KN_WB_W:0] wb_free_i,
    input logic [KN_MTRK_W:0] trk_free_i,
    input logic [        3:0] rsp_free_i,
    input logic [        3:0] ack_free_i,
    input logic               merge_wait_i,

    // Wake events
    input logic                 retire_i,
    input logic [KN_LINE_W-1:0] retire_line_i,
    input logic                 fill_i,
    input logic                 fill_err_i,
    input logic                 merge_done_i,
    input logic                 merge_err_i,
    input logic                 wb_freed_i,
    input logic                 trk_freed_i,
    input logic [KN_LINE_W-1:0] trk_line_i,
    input logic                 rmw_done_i,
    input logic                 rmw_set_i,
    input logic                 rsp_freed_i
);

  localparam int unsigned Depth = KN_REPLAY_DEPTH;
  localparam int unsigned SlotW = KN_REPLAY_W;
  localparam int unsigned CountW = $clog2(BACKSTOP + 2);

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk_i) rst_n <= 1'b1;

  // Unit under test, at two sets so that one set bit is compared
  logic out_valid;
  logic [SlotW-1:0] pick_slot;

  kn_replay_q #(
      .NUM_SETS(2),
      .BACKSTOP(BACKSTOP)
`ifdef KN_PICK_INVARIANTS
      ,
      .STARVE_PASSES(STARVE_PASSES)
`endif
  ) u_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .push_i              (push_i),
      .push_entry_i        (push_entry_i),
      .out_valid_o         (out_valid),
      .out_op_o            (),
      .out_cause_o         (),
      .pop_i               (pop_i),
      .lookup_by_line_t2_i (1'b0),
      .lookup_line_t2_i    ('0),
      .lookup_age_t2_i     ('0),
      .lookup_match_t2_o   (),
      .free_count_o        (),
      .rsv_valid_o         (),
      .rsv_slot_o          (),
      .pick_slot_o         (pick_slot),
      .flight_slot_o       (),
      .older_o             (),
      .mshr_free_count_i   (mshr_free_i),
      .mem_wb_free_count_i (wb_free_i),
      .mem_trk_free_count_i(trk_free_i),
      .data_rsp_free_i     (rsp_free_i),
      .data_ack_free_i     (ack_free_i),
      .data_merge_wait_i   (merge_wait_i),
      .mshr_retire_i       (retire_i),
      .mshr_retire_line_i  (retire_line_i),
      .mem_fill_i          (fill_i),
      .mem_fill_err_i      (fill_err_i),
      .data_merge_done_i   (merge_done_i),
      .data_merge_err_i    (merge_err_i),
      .mem_wb_freed_i      (wb_freed_i),
      .mem_trk_freed_i     (trk_freed_i),
      .mem_trk_freed_line_i(trk_line_i),
      .data_rmw_done_i     (rmw_done_i),
      .data_rmw_done_set_i (rmw_set_i),
      .data_rsp_freed_i    (rsp_freed_i),
      .backstop_count_o    ()
  );

  // Slot use. The slot that a new push takes is not a port, so it is read
  // from the queue.
  logic [Depth-1:0] valid;
  logic [Depth-1:0] queued;
  logic [Depth-1:0] new_slot;
  logic t4_back;
  logic [SlotW-1:0] t4_slot;
  logic [Depth-1:0] pushed;
  logic [Depth-1:0] offered;

  assign valid = u_queue.valid_q;
  assign queued = u_queue.queued;
  assign new_slot = u_queue.new_slot;
  assign t4_back = u_queue.flight_valid_q[3];
  assign t4_slot = u_queue.flight_slot_q[3];
  assign pushed = new_slot | ((push_i && t4_back) ? (Depth'(1) << t4_slot) : '0);
  assign offered = out_valid ? (Depth'(1) << pick_slot) : '0;

  // Age order and line of the slots, from the pushes: a new operation is
  // younger than every operation in the queue or on its way back to T4
  logic [Depth-1:0][Depth-1:0] older_q;
  logic [Depth-1:0] by_line_q;
  logic [KN_LINE_W-1:0] line_q[Depth];

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (new_slot[slot]) begin
        older_q[slot] <= valid;
        by_line_q[slot] <= kn_op_by_line(push_entry_i.op);
        line_q[slot] <= push_entry_i.op.line;
      end else begin
        older_q[slot] <= older_q[slot] & ~new_slot;
      end
    end
  end

  function automatic logic same_line(input int slot, input int other);
    return by_line_q[slot] && by_line_q[other] && (line_q[slot] == line_q[other]);
  endfunction

  // An operation is held back by an older operation of its line, or passed
  // over for an older or a starved operation that the queue offers
  logic [Depth-1:0] held;
  logic [Depth-1:0] passed;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      held[slot] = 1'b0;
      for (int other = 0; other < Depth; other++) begin
        if (valid[other] && older_q[slot][other] && same_line(slot, other)) held[slot] = 1'b1;
      end
      passed[slot] = out_valid && (older_q[slot][pick_slot] || u_queue.starved_q[pick_slot]);
    end
  end

  // Environment
  always_comb begin
    if (rst_n) begin
      // Ingress pops only what is offered
      assume (!pop_i || out_valid);

      // A new operation finds a free slot (replay rule 3), and an operation
      // that comes back to T4 from the queue either commits or is pushed
      // back as itself
      if (push_i && !t4_back) assume (valid != '1);
      if (push_i && t4_back) begin
        assume (push_entry_i.op.op == u_queue.entry_q[t4_slot].op.op);
        assume (push_entry_i.op.by_way == u_queue.entry_q[t4_slot].op.by_way);
        assume (push_entry_i.op.line == u_queue.entry_q[t4_slot].op.line);
      end
      assume (push_entry_i.cause inside {[KN_RPL_MSHR_FULL : KN_RPL_MON_BUSY]});

      // Free counts within their tables
      assume (32'(mshr_free_i) <= KN_MSHRS);
      assume (32'(wb_free_i) <= KN_WB_DEPTH);
      assume (32'(trk_free_i) <= KN_MTRK_DEPTH);
      assume (32'(rsp_free_i) <= KN_RSP_FIFO_DEPTH && 32'(ack_free_i) <= KN_RSP_FIFO_DEPTH);
    end
  end

  // Cycles from the push in which an operation is queued and neither
  // offered, held back nor passed over
  logic [CountW-1:0] skipped_q[Depth];

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (!rst_n || pushed[slot] || !queued[slot]) begin
        skipped_q[slot] <= '0;
      end else if (!offered[slot] && !held[slot] && !passed[slot] && skipped_q[slot] != '1) begin
        skipped_q[slot] <= skipped_q[slot] + 1'b1;
      end
    end
  end

`ifdef KN_BACKSTOP
  // There are at most BACKSTOP such cycles
  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < Depth; slot++) begin
        assert (32'(skipped_q[slot]) <= BACKSTOP);
      end
    end
  end
`endif


`ifdef KN_PICK
  // Pick bound. A woken operation that no older operation of its line holds
  // back is ready, and it counts the pops of other operations until it is
  // popped or stops being ready. It is passed over at most STARVE_PASSES
  // times before it is starved and then at most once by each older
  // operation.
  localparam int unsigned PickBound = STARVE_PASSES + Depth - 1;

  logic [Depth-1:0] ready;
  logic [Depth-1:0] popped;
  logic [Depth-1:0] pick_passed;
  logic [4:0] passed_q[Depth];

  assign popped = pop_i ? offered : '0;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      ready[slot] = queued[slot] && (u_queue.seen_q[slot] || u_queue.level_q[slot]) && !held[slot];
      pick_passed[slot] = ready[slot] && (popped != '0) && !popped[slot];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (!rst_n || !ready[slot] || popped[slot]) begin
        passed_q[slot] <= '0;
      end else if (pick_passed[slot] && passed_q[slot] != '1) begin
        passed_q[slot] <= passed_q[slot] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < Depth; slot++) begin
        assert (32'(passed_q[slot]) <= PickBound);
      end
    end
  end
`endif

`ifdef KN_PICK_INVARIANTS
  // The pass count of the queue is the property's count cut at
  // STARVE_PASSES, and the starved flags are the ready slots at that count.
  // Once a slot is starved, each pass pops an older starved slot, which is
  // recorded. A recorded slot that is still older has been passed over at
  // most as often as the starved slot since, so it cannot be starved again
  // while the starved slot waits, and the record counts distinct slots.
  logic [Depth-1:0][Depth-1:0] passers_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (!rst_n || !ready[slot] || popped[slot]) begin
        passers_q[slot] <= '0;
      end else if (pick_passed[slot] && u_queue.starved_q[slot]) begin
        passers_q[slot] <= passers_q[slot] | popped;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < Depth; slot++) begin
        assert (ready[slot] == u_queue.ready[slot]);
        assert (u_queue.passes_q[slot] == ((32'(passed_q[slot]) < STARVE_PASSES) ?
            passed_q[slot] : 5'(STARVE_PASSES)));
        assert (u_queue.starved_q[slot] == (ready[slot]
            && (32'(u_queue.passes_q[slot]) == STARVE_PASSES)));
        assert (!passers_q[slot][slot]);
        if (32'(passed_q[slot]) < STARVE_PASSES) begin
          assert (passers_q[slot] == '0);
        end else begin
          assert (32'(passed_q[slot]) == STARVE_PASSES + 32'($countones(passers_q[slot])));
        end
        for (int other = 0; other < Depth; other++) begin
          if (passers_q[slot][other] && valid[other] && older_q[slot][other]) begin
            assert (32'(u_queue.passes_q[other]) + STARVE_PASSES <= 32'(passed_q[slot]));
          end
        end
      end
    end
  end
`endif

`ifdef KN_COVER
  // An operation is offered after the full count, the backstop wakes an
  // operation with an older one in the queue, and it fires twice
  logic [Depth-1:0] backstop_wake;

  assign backstop_wake = u_queue.backstop_wake;

  logic [Depth-1:0] skipped_full;
  logic [Depth-1:0] oldest;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      skipped_full[slot] = 32'(skipped_q[slot]) == BACKSTOP;
      oldest[slot] = queued[slot] && ((older_q[slot] & valid) == '0);
    end
  end

  // Fields the queue only stores are held at zero, and lines are kept to
  // two, so that the search stays short
  always_comb begin
    if (rst_n) begin
      assume (push_entry_i.op.line[KN_LINE_W-1:2] == '0);
      assume (push_entry_i.op.port == '0 && !push_entry_i.op.io_port);
      assume (push_entry_i.op.axi_id == '0 && push_entry_i.op.tag == '0);
      assume (push_entry_i.op.part == '0 && push_entry_i.op.hint == KN_HINT_NORMAL);
      assume (!push_entry_i.op.stash && !push_entry_i.op.excl && !push_entry_i.op.full_line);
      assume (push_entry_i.op.wdb_idx == '0 && push_entry_i.op.amo == '0);
      assume (push_entry_i.op.way == '0 && push_entry_i.op.mshr == '0);
      assume (push_entry_i.op.age == '0);
      assume (retire_line_i[KN_LINE_W-1:2] == '0 && trk_line_i[KN_LINE_W-1:2] == '0);

      cover ((skipped_full & offered) != '0);
      cover ((backstop_wake & ~oldest) != '0);
      cover ((skipped_full & offered & ~oldest) != '0);
      cover (u_queue.backstop_count_o >= 32'd2);
    end
  end
`endif

`ifdef KN_INVARIANTS
  localparam logic [1:0] SlotFlight = 2'd2;

  // Each slot on its way back to T4 is in flight and in one stage only. The
  // order is a strict total order of the live slots and agrees with the
  // queue's own
  // matrices, the lines agree with the stored operations, the starved flags
  // are ready slots and their OR is the registered one, the backstop
  // counter of an operation that is not woken stays below its limit, and
  // such an operation has been skipped at most as often as its backstop
  // counter has counted.
  logic line_blocker;

  always_comb begin
    line_blocker = 1'b0;
    if (rst_n) begin
      assert (u_queue.starved_any_q == (u_queue.starved_q != '0));
      assert ((u_queue.starved_q & ~u_queue.ready) == '0);
      for (int stage = 0; stage < 4; stage++) begin
        if (u_queue.flight_valid_q[stage]) begin
          assert (u_queue.state_q[u_queue.flight_slot_q[stage]] == SlotFlight);
          for (int later = stage + 1; later < 4; later++) begin
            if (u_queue.flight_valid_q[later]) begin
              assert (u_queue.flight_slot_q[later] != u_queue.flight_slot_q[stage]);
            end
          end
        end
      end
      for (int slot = 0; slot < Depth; slot++) begin
`ifdef KN_BACKSTOP
        assert (32'(skipped_q[slot]) <= BACKSTOP);
        if (queued[slot] && !u_queue.seen_q[slot]) begin
          assert (32'(u_queue.unwoken_q[slot]) < BACKSTOP);
          assert (32'(skipped_q[slot]) <= 32'(u_queue.unwoken_q[slot]));
        end
`endif
        if (valid[slot]) begin
          assert (!older_q[slot][slot]);
          assert (by_line_q[slot] == kn_op_by_line(u_queue.entry_q[slot].op));
          assert (line_q[slot] == u_queue.entry_q[slot].op.line);
          for (int other = 0; other < Depth; other++) begin
            if (valid[other]) begin
              assert (older_q[slot][other] == u_queue.older_q[slot][other]);
              if (other != slot) assert (older_q[slot][other] != older_q[other][slot]);
              for (int third = 0; third < Depth; third++) begin
                if (valid[third] && older_q[slot][other] && older_q[other][third]) begin
                  assert (older_q[slot][third]);
                end
              end
              line_blocker = older_q[slot][other] && same_line(slot, other);
              assert (u_queue.blocker_q[slot][other] == line_blocker);
            end
          end
        end
      end
    end
  end
`endif

endmodule
