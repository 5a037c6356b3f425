// Bound checker of kn_tagpipe: one way per line, occupancy against the tag
// contents, quota on allocation, replay order, queue admission and the tag
// error FIFO, exclusive monitor sets in request order, the copy of a lost way
module kn_tagpipe_chk
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned QueueCntW = $clog2(KN_REPLAY_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_q,

    // Tag writes
    input logic         [KN_WAYS-1:0]            tag_we,
    input logic         [KN_WAYS-1:0][SET_W-1:0] tag_wset,
    input kn_tp_entry_t [KN_WAYS-1:0]            tag_wentry,

    // Commit and counters
    input kn_tp_dec_t                                 dec_t4_q,
    input kn_pipe_op_t                                t4_op_q,
    input logic                                       t3_valid_q,
    input kn_tp_part_t                                part_row_t3_q,
    input logic        [KN_PARTS-1:0][KN_QUOTA_W-1:0] occ_q,
    input logic        [KN_PARTS-1:0][KN_QUOTA_W-1:0] stash_occ_q,

    // Tag error event FIFO
    input logic       err_push,
    input logic [2:0] err_count,

    // Replay queue
    input logic          [KN_REPLAY_DEPTH-1:0]                      queue_valid_q,
    input kn_tp_replay_t [KN_REPLAY_DEPTH-1:0]                      queue_entry_q,
    input logic          [KN_REPLAY_DEPTH-1:0][KN_REPLAY_DEPTH-1:0] queue_older_q,
    input logic          [KN_REPLAY_DEPTH-1:0]                      queue_select,
    input logic                                                     queue_flight_t4,
    input logic          [    KN_REPLAY_W-1:0]                      queue_flight_slot_t4,
    input logic          [      QueueCntW-1:0]                      queue_free,
    input logic                                                     ingress_tagpipe_valid_i,
    input kn_pipe_op_t                                              ingress_tagpipe_op_i,
    input logic                                                     ingress_tagpipe_replay_pop_i,
    input logic                                                     tagpipe_ingress_admit_o,
    input logic                                                     tagpipe_ingress_replay_valid_o,
    input kn_pipe_op_t                                              tagpipe_ingress_replay_op_o,

    // Monitor sets in the T4 slot and MSHR events
    input logic                         mon_set_t4,
    input logic                         mon_deferred_t4,
    input logic [KN_PORT_W+KN_ID_W-1:0] mon_pair_t4,
    input logic [        KN_MSHR_W-1:0] mshr_alloc_idx_t4,
    input logic                         mshr_retire,
    input logic [        KN_MSHR_W-1:0] mshr_retire_idx,

    // Monitor state at the start of the cycle
    input logic [KN_EXCL_MONS-1:0]                mon_valid,
    input logic [KN_EXCL_MONS-1:0][KN_PORT_W-1:0] mon_port,
    input logic [KN_EXCL_MONS-1:0][  KN_ID_W-1:0] mon_id,
    input logic [KN_EXCL_MONS-1:0][KN_LINE_W-1:0] mon_line,

    // Valid monitors of the pair of the update in the T4 slot
    input logic [KN_EXCL_MONS-1:0] mon_pair_match_t4,

    // T3 entries and RRPVs as corrected for the decision and inside kn_repl
    input kn_tp_entry_t [     KN_WAYS-1:0] entry_t3_decide,
    input kn_tp_entry_t [     KN_WAYS-1:0] entry_t3_repl,
    input logic         [KN_TP_RRIP_W-1:0] rrip_t3_decide,
    input logic         [KN_TP_RRIP_W-1:0] rrip_t3_repl,

    // Lowest lost way of T2, whose copy goes to T3, and the lost ways of T3
    input logic [KN_WAYS-1:0] lost_first_t2,
    input logic [KN_WAYS-1:0] ue_lost_t3
);

  // Checks stay off while the tag RAMs are cleared after reset
  `define KN_CHK_HOLD init_q
  `include "kn_chk_prologue.svh"

  // Shadow of the tag contents, written like the RAMs (simulation only)
  kn_tp_entry_t shadow[NUM_SETS][KN_WAYS];
  int shadow_occ[KN_PARTS];
  int shadow_stash_occ[KN_PARTS];
  logic [NUM_SETS-1:0] set_written;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        for (int way = 0; way < KN_WAYS; way++) begin
          shadow[set][way] = '0;
        end
      end
      for (int part = 0; part < KN_PARTS; part++) begin
        shadow_occ[part] = 0;
        shadow_stash_occ[part] = 0;
      end
      set_written <= '0;
    end else begin
      set_written <= '0;
      for (int way = 0; way < KN_WAYS; way++) begin
        if (tag_we[way]) begin
          if (shadow[tag_wset[way]][way].valid) shadow_occ[shadow[tag_wset[way]][way].part]--;
          if (tag_wentry[way].valid) shadow_occ[tag_wentry[way].part]++;
          if (shadow[tag_wset[way]][way].valid && shadow[tag_wset[way]][way].stash) begin
            shadow_stash_occ[shadow[tag_wset[way]][way].part]--;
          end
          if (tag_wentry[way].valid && tag_wentry[way].stash) begin
            shadow_stash_occ[tag_wentry[way].part]++;
          end
          shadow[tag_wset[way]][way] = tag_wentry[way];
          set_written[tag_wset[way]] <= 1'b1;
        end
      end
    end
  end

  // A line in at most one way of its set
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int set = 0; set < NUM_SETS; set++) begin
      if (set_written[set]) begin
        for (int first = 0; first < KN_WAYS; first++) begin
          for (int second = first + 1; second < KN_WAYS; second++) begin
            if (shadow[set][first].valid && shadow[set][second].valid
                && (shadow[set][first].tag == shadow[set][second].tag)) begin
              duplicate = 1'b1;
            end
          end
        end
      end
    end
  end

  a_one_way_per_line :
  assert property (@(posedge clk_i) disable iff (check_off) !duplicate);

  // Occupancy and stash occupancy equal the tag contents
  logic occ_mismatch;
  logic stash_occ_mismatch;

  always_comb begin
    occ_mismatch = 1'b0;
    stash_occ_mismatch = 1'b0;
    for (int part = 0; part < KN_PARTS; part++) begin
      if (int'(occ_q[part]) != shadow_occ[part]) occ_mismatch = 1'b1;
      if (int'(stash_occ_q[part]) != shadow_stash_occ[part]) stash_occ_mismatch = 1'b1;
    end
  end

  a_occupancy_matches_tags :
  assert property (@(posedge clk_i) disable iff (check_off) !occ_mismatch);

  a_stash_occupancy_matches_tags :
  assert property (@(posedge clk_i) disable iff (check_off) !stash_occ_mismatch);

  // An allocation never raises occupancy above the quota of its lookup
  logic [KN_QUOTA_W-1:0] quota_t4;

  always_ff @(posedge clk_i) begin
    if (t3_valid_q) quota_t4 <= part_row_t3_q.quota;
  end

  a_allocation_within_quota :
  assert property (@(posedge clk_i) disable iff (check_off)
      dec_t4_q.occ_inc && !(dec_t4_q.occ_dec0 && (dec_t4_q.occ_dec0_part == dec_t4_q.occ_inc_part))
      |-> occ_q[dec_t4_q.occ_inc_part] < quota_t4);

  // Replay order: nothing leaves the queue or commits ahead of an older
  // queued operation of its line
  function automatic logic older_queued(input kn_pipe_op_t op,
                                        input logic [KN_REPLAY_DEPTH-1:0] older);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < KN_REPLAY_DEPTH; slot++) begin
      if (queue_valid_q[slot] && older[slot] && kn_op_by_line(
              queue_entry_q[slot].op
          ) && kn_op_by_line(
              op
          ) && (queue_entry_q[slot].op.line == op.line)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Entries older than the offered one and than the operation in T4, from
  // the queue's order matrix. A new operation in T4 is younger than every
  // entry.
  logic [KN_REPLAY_DEPTH-1:0] older_than_offer;
  logic [KN_REPLAY_DEPTH-1:0] older_than_t4;

  always_comb begin
    older_than_offer = '0;
    for (int slot = 0; slot < KN_REPLAY_DEPTH; slot++) begin
      if (queue_select[slot]) older_than_offer = queue_older_q[slot];
    end
    older_than_t4 = queue_flight_t4 ? queue_older_q[queue_flight_slot_t4] : '1;
  end

  a_replay_leaves_in_age_order :
  assert property (@(posedge clk_i) disable iff (check_off)
      ingress_tagpipe_replay_pop_i |-> tagpipe_ingress_replay_valid_o && !older_queued(
      tagpipe_ingress_replay_op_o, older_than_offer
  ));

  a_commit_behind_older_replays :
  assert property (@(posedge clk_i) disable iff (check_off) dec_t4_q.commit |-> !older_queued(
      t4_op_q, older_than_t4
  ));

  // Admission: the queue never overflows, and port requests enter only
  // while admitted
  a_queue_never_overflows :
  assert property (@(posedge clk_i) disable iff (check_off) dec_t4_q.replay |-> queue_free != '0);

  a_port_request_admitted :
  assert property (@(posedge clk_i) disable iff (check_off)
      ingress_tagpipe_valid_i && !ingress_tagpipe_op_i.replayed && kn_op_port(
      ingress_tagpipe_op_i
  ) |-> tagpipe_ingress_admit_o);

  // A tag error record always finds a free entry, because T3 replays a
  // lookup whose record would not
  a_err_fifo_never_overflows :
  assert property (@(posedge clk_i) disable iff (check_off) err_push |-> err_count < 3'd4);

  // Monitor sets of a pair are made in the order their requests committed:
  // a hit sets at its own commit, a deferred set carries the commit cycle of
  // the miss that allocated its MSHR
  longint unsigned cycle_q;
  longint unsigned alloc_cycle[KN_MSHRS];
  longint unsigned defer_cycle_q;
  longint unsigned apply_cycle_q;
  longint unsigned last_set[int unsigned];
  longint unsigned set_cycle;
  logic set_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 1;
    end else begin
      cycle_q <= cycle_q + 1;
      if (dec_t4_q.mshr_alloc && dec_t4_q.mon_defer_set) alloc_cycle[mshr_alloc_idx_t4] <= cycle_q;
      if (mshr_retire) defer_cycle_q <= alloc_cycle[mshr_retire_idx];
      apply_cycle_q <= defer_cycle_q;
    end
  end

  always_comb begin
    set_cycle = mon_deferred_t4 ? apply_cycle_q : cycle_q;
    set_in_order = !last_set.exists(int'(mon_pair_t4)) || (last_set[int'(mon_pair_t4)] < set_cycle);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_set.delete();
    end else if (mon_set_t4 && !check_off) begin
      last_set[int'(mon_pair_t4)] = set_cycle;
    end
  end

  a_monitor_sets_in_order :
  assert property (@(posedge clk_i) disable iff (check_off) mon_set_t4 |-> set_in_order)
  else $error("monitor of pair %0h set by an older request after a younger one", mon_pair_t4);

  // An exclusive write commits as performed exactly when its pair holds a
  // monitor on its line in the state that every older update has reached
  logic excl_write_t4;
  logic excl_performed_t4;
  logic excl_failed_t4;
  logic excl_monitor_t4;

  assign excl_write_t4 = dec_t4_q.commit && t4_op_q.excl && (t4_op_q.op == KN_OP_WRITE);
  assign excl_performed_t4 = excl_write_t4
      && (dec_t4_q.mon_clear || dec_t4_q.mon_defer_clear || dec_t4_q.mshr_append);
  assign excl_failed_t4 = excl_write_t4 && dec_t4_q.ack_now && dec_t4_q.wdb_free
      && !dec_t4_q.data_valid && (dec_t4_q.ack_resp == KN_RESP_OKAY);

  always_comb begin
    excl_monitor_t4 = 1'b0;
    for (int mon = 0; mon < KN_EXCL_MONS; mon++) begin
      if (mon_valid[mon] && (mon_port[mon] == t4_op_q.port) && (mon_id[mon] == t4_op_q.axi_id)
          && (mon_line[mon] == t4_op_q.line)) begin
        excl_monitor_t4 = 1'b1;
      end
    end
  end

  a_excl_write_performed_with_monitor :
  assert property (@(posedge clk_i) disable iff (check_off) excl_performed_t4 |-> excl_monitor_t4)
  else $error("exclusive write of line %0h performed with no monitor", t4_op_q.line);

  a_excl_write_failed_without_monitor :
  assert property (@(posedge clk_i) disable iff (check_off) excl_failed_t4 |-> !excl_monitor_t4)
  else $error("exclusive write of line %0h failed with a monitor held", t4_op_q.line);

  // A pair holds at most one monitor, which the T4 slot takes without a
  // search
  a_monitor_one_per_pair :
  assert property (@(posedge clk_i) disable iff (check_off) $onehot0(mon_pair_match_t4))
  else $error("pair %0h holds more than one monitor", mon_pair_t4);

  // kn_repl applies the T4 writes to its own copy of the T3 entries, which
  // must match the copy that the decision reads
  a_repl_entries_match_decision :
  assert property (@(posedge clk_i) disable iff (check_off)
      t3_valid_q |-> (entry_t3_repl == entry_t3_decide) && (rrip_t3_repl == rrip_t3_decide));

  // T3 invalidates no lost way other than the one whose copy it holds, so
  // the counters lose exactly the lines that the tags lose
  logic [KN_WAYS-1:0] lost_first_t3_q;

  always_ff @(posedge clk_i) begin
    lost_first_t3_q <= lost_first_t2;
  end

  a_lost_way_has_copy :
  assert property (@(posedge clk_i) disable iff (check_off)
      t3_valid_q |-> (ue_lost_t3 & ~lost_first_t3_q) == '0);

  a_fill_inval_never_replays :
  assert property (@(posedge clk_i) disable iff (check_off)
      dec_t4_q.replay |-> t4_op_q.op != KN_OP_FILL_INVAL);

endmodule
