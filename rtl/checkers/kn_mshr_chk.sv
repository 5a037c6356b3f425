// Bound checker of kn_mshr.
//
// Besides the use of the commit and merge ports we check one MSHR per line
// and bounded retirement, as the formal harness does. The retirement bound is
// counted from the fill handshake, which is also the merge start, and assumes
// the list pops, bank writes and invalidation hand-off of the parameters below.
// Cycles in which an entry is held for a tag repair are not counted, because
// their number depends on the repair pass and not on the MSHR.
module kn_mshr_chk
  import kn_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned NUM_ENTRIES = KN_MSHRS,
    // Cycles an offered list element waits for its pop
    parameter int unsigned POP_WAIT_MAX = 4,
    // Lists between walk start and bank write, and the bank wait of the
    // oldest of them (a starving fill gets its bubble)
    parameter int unsigned FILL_SLOTS = 4,
    parameter int unsigned BANK_WAIT_MAX = 24,
    // Invalidation offer to ingress acceptance, and acceptance to its commit
    // in T4. kn_slice_chk checks both at the slice, and kn_ingress overtakes
    // the replays with an invalidation that has waited two cycles.
    parameter int unsigned INVAL_ACCEPT_MAX = 2,
    parameter int unsigned INVAL_COMMIT_MAX = 4,
    // The tail is held while two ops may still append, closed lists are
    // written in walk order, waiting invalidations are offered in turn and
    // retirement takes the lowest index first
    parameter int unsigned WALK_MAX = 2 + KN_SEC_MAX * (POP_WAIT_MAX + 1),
    parameter int unsigned CLOSED_MAX = FILL_SLOTS * (BANK_WAIT_MAX + 1),
    parameter int unsigned RETIRE_WAIT_MAX = NUM_ENTRIES - 1,
    parameter int unsigned INVAL_PICK_MAX = (INVAL_ACCEPT_MAX + 1)
        + (NUM_ENTRIES - 1) * (INVAL_ACCEPT_MAX + 2),
    parameter int unsigned POST_MAX = 2 + INVAL_PICK_MAX + INVAL_ACCEPT_MAX + INVAL_COMMIT_MAX + 1
        + RETIRE_WAIT_MAX,
    parameter int unsigned RETIRE_BOUND = WALK_MAX + CLOSED_MAX + POST_MAX,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned CountW = KN_SEC_W + 1,
    localparam int unsigned AgeW = $clog2(RETIRE_BOUND + 2)
) (
    // The checks read only some fields of the records
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic           [KN_LINE_W-1:0] tagpipe_mshr_line_t2_i,
    input logic           [  KN_WAYS-1:0] mshr_tagpipe_pending_ways_t2_o,
    input logic           [  KN_WAYS-1:0] tagpipe_mshr_repair_ways_t2_i,
    input logic                           mshr_tagpipe_repair_t2_o,
    input kn_mshr_alloc_t                 mshr_tagpipe_repair_info_t2_o,

    input logic                           tagpipe_mshr_alloc_t4_i,
    input kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_i,
    input logic                           tagpipe_mshr_append_t4_i,
    input logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_i,
    input logic           [KN_MSHR_W-1:0] mshr_tagpipe_alloc_idx_t4_o,
    input logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t2_o,
    input logic           [  KN_MSHR_W:0] mshr_tagpipe_free_count_t3_o,
    input logic                           tagpipe_mshr_inval_done_t4_i,
    input logic           [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_i,
    input logic                           tagpipe_mshr_repair_done_t4_i,
    input logic                           mshr_tagpipe_retire_o,
    input logic           [KN_MSHR_W-1:0] mshr_tagpipe_retire_idx_o,
    input logic                           data_mshr_merge_start_i,
    input logic           [KN_MSHR_W-1:0] data_mshr_merge_idx_i,
    input logic                           mshr_data_sec_valid_o,
    input kn_sec_t                        mshr_data_sec_o,
    input logic                           mshr_data_sec_last_o,
    input logic                           data_mshr_sec_pop_i,
    input logic                           data_mshr_merge_done_i,
    input logic                           mshr_ingress_inval_valid_o,
    input kn_pipe_op_t                    mshr_ingress_inval_op_o,
    input logic                           ingress_mshr_inval_ready_i,
    input logic                           mem_mshr_fill_i,
    input logic           [KN_MSHR_W-1:0] mem_mshr_fill_idx_i,
    input logic                           mshr_mem_req_valid_o,
    input logic                           mem_mshr_req_ready_i,
    input logic                           mem_mshr_req_blocked_i,

    // Internal state
    input logic           [NUM_ENTRIES-1:0] valid_q,
    input logic           [NUM_ENTRIES-1:0] retire_blocked,
    input logic           [NUM_ENTRIES-1:0] repair_sel,
    input logic           [NUM_ENTRIES-1:0] hold_q,
    input logic           [NUM_ENTRIES-1:0] hold_release,
    input kn_mshr_alloc_t [NUM_ENTRIES-1:0] record_q,
    input logic           [     CountW-1:0] count_q       [NUM_ENTRIES],
    input logic                             merge_active_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "kn_chk_prologue.svh"

  logic [KN_MSHR_W-1:0] data_mshr_merge_idx_q;
  logic [NUM_ENTRIES-1:0] filled_q;
  logic [NUM_ENTRIES-1:0] inval_sent_q;
  logic [AgeW-1:0] age_q[NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] closed_q;
  logic [3:0] closed_count_q;
  logic walk_close;

  assign walk_close = data_mshr_sec_pop_i && mshr_data_sec_last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_count_q <= '0;
    end else begin
      closed_count_q <= closed_count_q + 4'(walk_close) - 4'(data_mshr_merge_done_i);
    end
  end

  // One MSHR per line, as the commit and retire ports show the table, so an
  // entry counts until its retirement is reported
  logic [NUM_ENTRIES-1:0] port_valid_q;
  logic [  KN_LINE_W-1:0] port_line_q  [NUM_ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
    end else begin
      if (mshr_tagpipe_retire_o) begin
        port_valid_q[mshr_tagpipe_retire_idx_o] <= 1'b0;
      end
      if (tagpipe_mshr_alloc_t4_i) begin
        port_valid_q[mshr_tagpipe_alloc_idx_t4_o] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tagpipe_mshr_alloc_t4_i) begin
      port_line_q[mshr_tagpipe_alloc_idx_t4_o] <= tagpipe_mshr_alloc_info_t4_i.line;
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_line
    logic [NUM_ENTRIES-1:0] same_line;
    always_comb begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        same_line[j] = port_valid_q[j] && (port_line_q[j] == port_line_q[i]);
      end
    end
    a_one_mshr_per_line :
    assert property (@(posedge clk_i) disable iff (check_off) port_valid_q[i] |-> $onehot(
        same_line
    ))
    else $error("two MSHRs hold line %h", port_line_q[i]);
  end

  logic [NUM_ENTRIES-1:0] alloc_line_match;
  always_comb begin
    for (int j = 0; j < NUM_ENTRIES; j++) begin
      alloc_line_match[j] = valid_q[j] && (record_q[j].line == tagpipe_mshr_alloc_info_t4_i.line);
    end
  end

  a_alloc_new_line :
  assert property (@(posedge clk_i) disable iff (check_off)
      tagpipe_mshr_alloc_t4_i |-> alloc_line_match == '0)
  else $error("allocation of a line that already has an MSHR");

  // Commit port use
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (check_off)
      tagpipe_mshr_alloc_t4_i |-> mshr_tagpipe_free_count_t2_o != '0 &&
      !valid_q[mshr_tagpipe_alloc_idx_t4_o])
  else $error("allocation with no free entry");

  a_one_list_write :
  assert property (@(posedge clk_i) disable iff (check_off)
      !(tagpipe_mshr_alloc_t4_i && tagpipe_mshr_append_t4_i))
  else $error("allocation and append in one cycle");

  a_append_open :
  assert property (@(posedge clk_i) disable iff (check_off)
      tagpipe_mshr_append_t4_i |-> valid_q[tagpipe_mshr_append_idx_t4_i] &&
      count_q[tagpipe_mshr_append_idx_t4_i] < CountW'(KN_SEC_MAX) &&
      !closed_q[tagpipe_mshr_append_idx_t4_i])
  else $error("append to a free, full or closed list");

  a_free_count :
  assert property (@(posedge clk_i) disable iff (check_off)
      32'(mshr_tagpipe_free_count_t2_o) == NUM_ENTRIES - $countones(
      valid_q
  ))
  else $error("free count does not match the table");

  // The T3 count may run one retirement ahead of the table, never more than
  // the entries free for the next T4
  a_free_count_t3 :
  assert property (@(posedge clk_i) disable iff (check_off) 1'b1 |=> 32'(NUM_ENTRIES - $countones(
      valid_q
  )) + 32'($past(
      tagpipe_mshr_alloc_t4_i
  )) >= 32'($past(
      mshr_tagpipe_free_count_t3_o
  )))
  else $error("T3 free count ahead of the entries freed");

  a_free_count_t3_lead :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_tagpipe_free_count_t3_o - mshr_tagpipe_free_count_t2_o <= (KN_MSHR_W + 1)'(1))
  else $error("T3 free count more than one retirement ahead");

  // Merge port use

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_mshr_merge_idx_q <= '0;
    end else if (data_mshr_merge_start_i) begin
      data_mshr_merge_idx_q <= data_mshr_merge_idx_i;
    end
  end

  // kn_data takes the fill from kn_mem in the cycle it starts the walk
  a_merge_start_filled :
  assert property (@(posedge clk_i) disable iff (check_off)
      data_mshr_merge_start_i |-> (filled_q[data_mshr_merge_idx_i] ||
      (mem_mshr_fill_i && mem_mshr_fill_idx_i == data_mshr_merge_idx_i)) &&
      (!merge_active_q || (data_mshr_sec_pop_i && mshr_data_sec_last_o)))
  else $error("merge start for an entry without a fill or during another walk");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (check_off)
      data_mshr_sec_pop_i |-> mshr_data_sec_valid_o)
  else $error("pop without a list element");

  a_element_held :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_data_sec_valid_o && !data_mshr_sec_pop_i && !data_mshr_merge_done_i |=>
      mshr_data_sec_valid_o && $stable(
      mshr_data_sec_o
  ) && $stable(
      mshr_data_sec_last_o
  ))
  else $error("list element changed before its pop");

  a_closed_lists :
  assert property (@(posedge clk_i) disable iff (check_off) closed_count_q <= 4'd4)
  else $error("more than four closed lists wait for their bank write");

  a_done_after_last :
  assert property (@(posedge clk_i) disable iff (check_off)
      data_mshr_merge_done_i |-> closed_count_q != '0)
  else $error("merge done before the closing pop");

  a_fill_once :
  assert property (@(posedge clk_i) disable iff (check_off)
      mem_mshr_fill_i |-> valid_q[mem_mshr_fill_idx_i] && !filled_q[mem_mshr_fill_idx_i])
  else $error("fill for a free entry or a second fill");

  a_inval_done_sent :
  assert property (@(posedge clk_i) disable iff (check_off)
      tagpipe_mshr_inval_done_t4_i |-> inval_sent_q[tagpipe_mshr_inval_idx_t4_i])
  else $error("invalidation commit for an entry that sent none");

  a_retire_valid :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_tagpipe_retire_o |-> filled_q[mshr_tagpipe_retire_idx_o])
  else $error("retirement of an entry without a fill");

  a_inval_op :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_ingress_inval_valid_o |-> mshr_ingress_inval_op_o.op == KN_OP_FILL_INVAL &&
      mshr_ingress_inval_op_o.by_way)
  else $error("malformed fill invalidation");

  a_req_outcome :
  assert property (@(posedge clk_i) disable iff (check_off)
      mem_mshr_req_ready_i || mem_mshr_req_blocked_i |->
      mshr_mem_req_valid_o && !(mem_mshr_req_ready_i && mem_mshr_req_blocked_i))
  else $error("request both accepted and refused, or answered when not offered");

  kn_valid_ready_chk #(
      .WIDTH($bits(kn_pipe_op_t))
  ) u_inval_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (mshr_ingress_inval_valid_o),
      .ready_i  (ingress_mshr_inval_ready_i),
      .payload_i(mshr_ingress_inval_op_o)
  );

  // Bounded retirement, counted from the fill handshake
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filled_q[i] <= 1'b0;
        inval_sent_q[i] <= 1'b0;
        closed_q[i] <= 1'b0;
        age_q[i] <= '0;
      end else begin
        if (walk_close && data_mshr_merge_idx_q == KN_MSHR_W'(i)) begin
          closed_q[i] <= 1'b1;
        end
        if (mshr_tagpipe_retire_o && mshr_tagpipe_retire_idx_o == KN_MSHR_W'(i)) begin
          filled_q[i] <= 1'b0;
          inval_sent_q[i] <= 1'b0;
          closed_q[i] <= 1'b0;
          age_q[i] <= '0;
        end else if (filled_q[i] && !retire_blocked[i] && age_q[i] != '1) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
        if (mem_mshr_fill_i && mem_mshr_fill_idx_i == KN_MSHR_W'(i)) begin
          filled_q[i] <= 1'b1;
          age_q[i] <= '0;
        end
        if (mshr_ingress_inval_valid_o && ingress_mshr_inval_ready_i &&
            mshr_ingress_inval_op_o.mshr == KN_MSHR_W'(i)) begin
          inval_sent_q[i] <= 1'b1;
        end
      end
    end

    a_bounded_retirement :
    assert property (@(posedge clk_i) disable iff (check_off) 32'(age_q[i]) <= RETIRE_BOUND)
    else $error("MSHR %0d not retired %0d cycles after its fill", i, RETIRE_BOUND);
  end

  // Repair record: the lowest way that is both named and pending, read from
  // the entry that holds that set and way
  logic [KN_WAYS-1:0] repair_wanted;
  logic [KN_WAYS-1:0] repair_below;
  logic [NUM_ENTRIES-1:0] repair_owner;
  logic [NUM_ENTRIES-1:0] repair_holder;

  assign repair_wanted = tagpipe_mshr_repair_ways_t2_i & mshr_tagpipe_pending_ways_t2_o;
  assign repair_below  = (KN_WAYS'(1) << mshr_tagpipe_repair_info_t2_o.way) - 1'b1;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      repair_holder[i] = valid_q[i] && !record_q[i].no_alloc
          && (record_q[i].line[SET_W-1:0] == tagpipe_mshr_line_t2_i[SET_W-1:0])
          && (record_q[i].way == mshr_tagpipe_repair_info_t2_o.way);
      repair_owner[i] = valid_q[i] && !record_q[i].no_alloc
          && (record_q[i].line == mshr_tagpipe_repair_info_t2_o.line)
          && (record_q[i].way == mshr_tagpipe_repair_info_t2_o.way)
          && (record_q[i].part == mshr_tagpipe_repair_info_t2_o.part)
          && (record_q[i].stash == mshr_tagpipe_repair_info_t2_o.stash);
    end
  end

  // Pending ways of the T2 set, from the table as T2 sees it
  logic [KN_WAYS-1:0] pending_seen;

  always_comb begin
    pending_seen = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (valid_q[i] && !record_q[i].no_alloc
          && (record_q[i].line[SET_W-1:0] == tagpipe_mshr_line_t2_i[SET_W-1:0])) begin
        pending_seen[record_q[i].way] = 1'b1;
      end
    end
  end

  a_pending_ways :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_tagpipe_pending_ways_t2_o == pending_seen)
  else
    $error(
        "pending ways %h of set %h, table holds %h",
        mshr_tagpipe_pending_ways_t2_o,
        tagpipe_mshr_line_t2_i[SET_W-1:0],
        pending_seen
    );

  a_repair_when_wanted :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_tagpipe_repair_t2_o == (repair_wanted != '0))
  else
    $error("repair record %b for named pending ways %h", mshr_tagpipe_repair_t2_o, repair_wanted);

  a_repair_lowest_way :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_tagpipe_repair_t2_o |-> repair_wanted[mshr_tagpipe_repair_info_t2_o.way]
      && ((repair_wanted & repair_below) == '0))
  else
    $error(
        "repair of way %0d, named pending ways %h", mshr_tagpipe_repair_info_t2_o.way, repair_wanted
    );

  // Entries of the T2 set whose way is named
  logic [NUM_ENTRIES-1:0] repair_named;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      repair_named[i] = valid_q[i] && !record_q[i].no_alloc
          && (record_q[i].line[SET_W-1:0] == tagpipe_mshr_line_t2_i[SET_W-1:0])
          && tagpipe_mshr_repair_ways_t2_i[record_q[i].way];
    end
  end

  // Every entry of a named way is held, the record's entry among them
  a_repair_named_held :
  assert property (@(posedge clk_i) disable iff (check_off)
      (repair_sel & ~repair_named) == '0 && (repair_named & ~retire_blocked) == '0)
  else $error("repair record of an entry that is not held");

  // The retirement port reports the pick of the cycle before
  logic [NUM_ENTRIES-1:0] retire_blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_blocked_q <= '0;
    end else begin
      retire_blocked_q <= retire_blocked;
    end
  end

  a_held_not_retired :
  assert property (@(posedge clk_i) disable iff (check_off)
      mshr_tagpipe_retire_o |-> !retire_blocked_q[mshr_tagpipe_retire_idx_o])
  else $error("MSHR %0d retired while held for a tag repair", mshr_tagpipe_retire_idx_o);

  a_repair_record :
  assert property (@(posedge clk_i) disable iff (check_off) mshr_tagpipe_repair_t2_o |-> $onehot(
      repair_owner
  ) && (mshr_tagpipe_repair_info_t2_o.line[SET_W-1:0] == tagpipe_mshr_line_t2_i[SET_W-1:0]))
  else
    $error(
        "repair record of line %h way %0d matches no entry of the set",
        mshr_tagpipe_repair_info_t2_o.line,
        mshr_tagpipe_repair_info_t2_o.way
    );

  // Allocation of each entry, counted, and the allocation that each repair
  // record in T3 and T4 was read from
  typedef struct packed {
    logic                 valid;
    logic [KN_MSHR_W-1:0] idx;
    logic [7:0]           alloc;
  } repair_rec_t;

  logic [7:0] alloc_count_q[NUM_ENTRIES];
  logic [KN_MSHR_W-1:0] repair_sel_idx;
  repair_rec_t repair_rec_t3_q;
  repair_rec_t repair_rec_t4_q;

  always_comb begin
    repair_sel_idx = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (repair_sel[i]) begin
        repair_sel_idx = KN_MSHR_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_rec_t3_q <= '0;
      repair_rec_t4_q <= '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        alloc_count_q[i] <= '0;
      end
    end else begin
      repair_rec_t3_q <= '{
          valid: mshr_tagpipe_repair_t2_o,
          idx: repair_sel_idx,
          alloc: alloc_count_q[repair_sel_idx]
      };
      repair_rec_t4_q <= repair_rec_t3_q;
      if (tagpipe_mshr_alloc_t4_i) begin
        alloc_count_q[mshr_tagpipe_alloc_idx_t4_o] <=
            alloc_count_q[mshr_tagpipe_alloc_idx_t4_o] + 1'b1;
      end
    end
  end

  // A hold is released only by the repair write of the record read from the
  // same allocation, and only a release or a new allocation ends a hold
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_hold
    a_hold_release_same_allocation :
    assert property (@(posedge clk_i) disable iff (check_off) hold_release[i] |->
        tagpipe_mshr_repair_done_t4_i && repair_rec_t4_q.valid &&
        repair_rec_t4_q.idx == KN_MSHR_W'(i) && repair_rec_t4_q.alloc == alloc_count_q[i] &&
        !(tagpipe_mshr_alloc_t4_i && mshr_tagpipe_alloc_idx_t4_o == KN_MSHR_W'(i)))
    else $error("hold of MSHR %0d released by the repair write of another allocation", i);

    a_hold_ended :
    assert property (@(posedge clk_i) disable iff (check_off) hold_q[i] |=> hold_q[i] || $past(
        hold_release[i]
    ) || $past(
        tagpipe_mshr_alloc_t4_i && mshr_tagpipe_alloc_idx_t4_o == KN_MSHR_W'(i)
    ))
    else $error("hold of MSHR %0d ended without its repair write", i);
  end

endmodule
