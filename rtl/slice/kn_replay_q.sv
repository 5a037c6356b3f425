// Replay queue of the tag pipeline. An entry waits for the event of its
// cause and then for every older entry of its line to leave, and the oldest
// ready entry is offered to ingress. Same-line and age relations are stored
// as matrices at push, so selection needs no compare of lines or ages.
module kn_replay_q
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned CountW = $clog2(KN_REPLAY_DEPTH + 1)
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

    // Rule 2 lookup in T2: an older entry of the same line
    input  logic                 lookup_by_line_t2_i,
    input  logic [KN_LINE_W-1:0] lookup_line_t2_i,
    input  logic [ KN_AGE_W-1:0] lookup_age_t2_i,
    output logic                 lookup_match_t2_o,

    output logic [CountW-1:0] free_count_o,

    // Oldest waiter for each reservable resource
    output logic [KN_RSV_NUM-1:0]               rsv_valid_o,
    output logic [KN_RSV_NUM-1:0][KN_AGE_W-1:0] rsv_age_o,

    // Wake events
    input logic                 mshr_retire_i,
    input logic [KN_LINE_W-1:0] mshr_retire_line_i,
    input logic                 mem_fill_i,
    input logic                 mem_wb_freed_i,
    input logic                 mem_trk_freed_i,
    input logic [KN_LINE_W-1:0] mem_trk_freed_line_i,
    input logic                 data_rmw_done_i,
    input logic [    SET_W-1:0] data_rmw_done_set_i,
    input logic                 data_rsp_freed_i
);

  localparam int unsigned Depth = KN_REPLAY_DEPTH;
  localparam int unsigned HistoryDepth = 3;

  typedef struct packed {
    logic                 retire;
    logic [KN_LINE_W-1:0] retire_line;
    logic                 fill;
    logic                 wb_freed;
    logic                 trk_freed;
    logic [KN_LINE_W-1:0] trk_line;
    logic                 rmw_done;
    logic [SET_W-1:0]     rmw_set;
    logic                 rsp_freed;
  } events_t;

  function automatic logic wakes(input events_t events, input kn_replay_e cause,
                                 input logic [KN_LINE_W-1:0] line);
    logic fired;
    unique case (cause)
      KN_RPL_MSHR_FULL: fired = events.fill || events.retire;
      KN_RPL_SEC_FULL, KN_RPL_MSHR_MERGE, KN_RPL_NO_ALLOC_MSHR:
      fired = events.retire && (events.retire_line == line);
      KN_RPL_WB_FULL: fired = events.wb_freed;
      KN_RPL_MTRK_FULL: fired = events.trk_freed;
      KN_RPL_RSP_FULL: fired = events.rsp_freed;
      KN_RPL_RMW_LOCK: fired = events.rmw_done && (events.rmw_set == line[SET_W-1:0]);
      KN_RPL_SET_PENDING:
      fired = events.retire && (events.retire_line[SET_W-1:0] == line[SET_W-1:0]);
      KN_RPL_LINE_TRACKED: fired = events.trk_freed && (events.trk_line == line);
      default: fired = 1'b1;
    endcase
    return fired;
  endfunction

  events_t events_now;
  events_t [HistoryDepth-2:0] history_q;

  assign events_now = '{
          retire: mshr_retire_i,
          retire_line: mshr_retire_line_i,
          fill: mem_fill_i,
          wb_freed: mem_wb_freed_i,
          trk_freed: mem_trk_freed_i,
          trk_line: mem_trk_freed_line_i,
          rmw_done: data_rmw_done_i,
          rmw_set: data_rmw_done_set_i,
          rsp_freed: data_rsp_freed_i
      };

  // Events of the last cycles, seen by no lookup of an operation that is
  // entering the queue now
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q[0] <= events_now;
      for (int unsigned stage = 1; stage < HistoryDepth - 1; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
    end
  end

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] fired_q;
  kn_tp_replay_t [Depth-1:0] entry_q;
  // blocker_q[i][j]: entry j is older than entry i and has its line
  logic [Depth-1:0][Depth-1:0] blocker_q;
  // older_q[i][j]: entry j is older than entry i
  logic [Depth-1:0][Depth-1:0] older_q;

  // Free slot for a push
  logic [Depth-1:0] free;
  logic [Depth-1:0] push_slot;

  assign free = ~valid_q;
  assign push_slot = push_i ? (free & ~(free - 1'b1)) : '0;

  // Selection: fired, not behind an older entry of its line, oldest
  logic [Depth-1:0] ready;
  logic [Depth-1:0] oldest_ready;
  logic [Depth-1:0] select;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      ready[slot] = valid_q[slot] && fired_q[slot] && ((blocker_q[slot] & valid_q) == '0);
    end
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      oldest_ready[slot] = ready[slot] && ((older_q[slot] & ready) == '0);
    end
  end

  assign select = oldest_ready & ~(oldest_ready - 1'b1);

  always_comb begin
    out_op_o = '0;
    out_cause_o = KN_RPL_NONE;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (select[slot]) begin
        out_op_o = entry_q[slot].op;
        out_cause_o = entry_q[slot].cause;
      end
    end
  end

  assign out_valid_o = select != '0;

  // Push relations
  logic [Depth-1:0] push_same_line;
  logic [Depth-1:0] push_older;
  logic push_fired;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      push_same_line[slot] = kn_op_by_line(entry_q[slot].op) && kn_op_by_line(push_entry_i.op) &&
          (entry_q[slot].op.line == push_entry_i.op.line);
      push_older[slot] = kn_age_older(entry_q[slot].op.age, push_entry_i.op.age);
    end
  end

  always_comb begin
    push_fired = wakes(events_now, push_entry_i.cause, push_entry_i.op.line);
    for (int unsigned stage = 0; stage < HistoryDepth - 1; stage++) begin
      push_fired = push_fired || wakes(history_q[stage], push_entry_i.cause, push_entry_i.op.line);
    end
  end

  logic [Depth-1:0] pop_slot;

  assign pop_slot = pop_i ? select : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (push_i || pop_i) begin
      valid_q <= (valid_q & ~pop_slot) | push_slot;
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fired_q[slot] <= 1'b0;
      end else if (push_slot[slot]) begin
        fired_q[slot] <= push_fired;
      end else if (valid_q[slot] && !fired_q[slot]) begin
        fired_q[slot] <= wakes(events_now, entry_q[slot].cause, entry_q[slot].op.line);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_slot[slot]) begin
        entry_q[slot] <= push_entry_i;
      end
    end

    // Row of a new entry, and its column in the other rows
    always_ff @(posedge clk_i) begin
      for (int unsigned other = 0; other < Depth; other++) begin
        if (push_slot[slot]) begin
          blocker_q[slot][other] <= valid_q[other] && push_same_line[other] && push_older[other];
          older_q[slot][other]   <= valid_q[other] && push_older[other];
        end else if (push_slot[other]) begin
          blocker_q[slot][other] <= push_same_line[slot] && !push_older[slot];
          older_q[slot][other]   <= !push_older[slot];
        end
      end
    end
  end

  // Rule 2 lookup
  always_comb begin
    lookup_match_t2_o = 1'b0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (valid_q[slot] && lookup_by_line_t2_i && kn_op_by_line(
              entry_q[slot].op
          ) && (entry_q[slot].op.line == lookup_line_t2_i) && kn_age_older(
              entry_q[slot].op.age, lookup_age_t2_i
          )) begin
        lookup_match_t2_o = 1'b1;
      end
    end
  end

  assign free_count_o = CountW'(Depth) - CountW'($countones(valid_q));

  // Oldest waiter per resource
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
        waiting[slot] = valid_q[slot] && (entry_q[slot].cause == cause);
      end
      rsv_valid_o[resource] = waiting != '0;
      rsv_age_o[resource]   = '0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (waiting[slot] && ((older_q[slot] & waiting) == '0)) begin
          rsv_age_o[resource] = entry_q[slot].op.age;
        end
      end
    end
  end

endmodule
