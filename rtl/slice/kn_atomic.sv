// Exclusive monitors: 64 entries keyed by request port and AXI ID, each
// holding one line. T2 compares every entry's line and pair once and applies
// the update then in the T4 slot to its own lookup, which is registered here
// for T3. T3 and T4 carry the two compare vectors and correct them by the
// update made in the cycle before, the T3 check applies the update in T4,
// and T4 commits. A set reuses the
// pair's own entry, else a free one, else the least recently set entry,
// tracked by a rank per entry (0 is the oldest).
//
// An update that depends on a fill is deferred to the fill. An MSHR
// remembers whether its primary is an exclusive read (set) and whether a
// write, atomic or stash was allocated or merged into it (clear), and we
// apply both when the entry retires after a good fill, set first. The
// deferred update uses the T2 compares in the retirement cycle and reaches
// the T4 slot two cycles later. While a deferred set of a pair is pending,
// pair_busy_t3_o makes T3 replay every exclusive access of that pair, so a
// later set of the pair by a hit can never be overwritten by the older
// deferred one.
module kn_atomic
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T2, with the update in the T4 slot already applied.
    // same_line_t4_t2_i is the operation in T4 on the T2 operation's line.
    input logic [KN_LINE_W-1:0] line_t2_i,
    input logic                 by_line_t2_i,
    input logic [KN_PORT_W-1:0] port_t2_i,
    input logic [  KN_ID_W-1:0] id_t2_i,
    input logic                 same_line_t4_t2_i,

    // Check in T3 against the update in T4
    input  logic [KN_LINE_W-1:0] line_t3_i,
    input  logic                 by_line_t3_i,
    input  logic [KN_PORT_W-1:0] port_t3_i,
    input  logic [  KN_ID_W-1:0] id_t3_i,
    input  logic                 same_line_t4_i,
    output logic                 excl_ok_t3_o,
    output logic                 busy_t3_o,
    output logic                 pair_busy_t3_o,

    // Updates of the operation in T4
    input logic                 set_t4_i,
    input logic                 clear_t4_i,
    input logic [KN_LINE_W-1:0] line_t4_i,
    input logic [KN_PORT_W-1:0] port_t4_i,
    input logic [  KN_ID_W-1:0] id_t4_i,

    // Deferred updates, recorded per MSHR in T4
    input logic                 alloc_t4_i,
    input logic [KN_MSHR_W-1:0] alloc_idx_t4_i,
    input logic                 alloc_set_t4_i,
    input logic                 alloc_clear_t4_i,
    input logic                 append_t4_i,
    input logic [KN_MSHR_W-1:0] append_idx_t4_i,
    input logic                 append_clear_t4_i,

    // Fill outcome and retirement of an MSHR
    input logic                 merge_done_i,
    input logic [KN_MSHR_W-1:0] merge_done_idx_i,
    input logic                 merge_err_i,
    input logic                 retire_i,
    input logic [KN_MSHR_W-1:0] retire_idx_i,
    input logic [KN_LINE_W-1:0] retire_line_i,

    // Monitor state, for the checker
    output logic [KN_EXCL_MONS-1:0] valid_o
);

  localparam int unsigned RankW = $clog2(KN_EXCL_MONS);
  localparam int unsigned PairW = KN_PORT_W + KN_ID_W;

  logic [KN_EXCL_MONS-1:0] valid_q;
  logic [KN_EXCL_MONS-1:0][KN_PORT_W-1:0] port_q;
  logic [KN_EXCL_MONS-1:0][KN_ID_W-1:0] id_q;
  logic [KN_EXCL_MONS-1:0][KN_LINE_W-1:0] line_q;
  logic [KN_EXCL_MONS-1:0][RankW-1:0] rank_q;

  assign valid_o = valid_q;

  // Deferred updates per MSHR: set and clear flags and the pair of the
  // exclusive read in flops. A set stays pending for its pair until the
  // entry retires, whatever the fill outcome.
  logic [KN_MSHRS-1:0] defer_set_q;
  logic [KN_MSHRS-1:0] defer_clear_q;
  logic [KN_MSHRS-1:0] fill_ok_q;
  logic [KN_MSHRS-1:0] set_pending_q;
  logic [KN_MSHRS-1:0][PairW-1:0] defer_pair_q;
  logic [PairW-1:0] retire_pair;
  logic defer_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_set_q   <= '0;
      defer_clear_q <= '0;
      fill_ok_q     <= '0;
      set_pending_q <= '0;
    end else begin
      if (merge_done_i) begin
        fill_ok_q[merge_done_idx_i] <= !merge_err_i;
      end
      if (append_t4_i && append_clear_t4_i) begin
        defer_clear_q[append_idx_t4_i] <= 1'b1;
      end
      if (retire_i) begin
        set_pending_q[retire_idx_i] <= 1'b0;
      end
      // An entry freed by this retirement can be allocated again in the same
      // cycle, so the allocation is applied last
      if (alloc_t4_i) begin
        defer_set_q[alloc_idx_t4_i] <= alloc_set_t4_i;
        defer_clear_q[alloc_idx_t4_i] <= alloc_clear_t4_i;
        fill_ok_q[alloc_idx_t4_i] <= 1'b0;
        set_pending_q[alloc_idx_t4_i] <= alloc_set_t4_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_t4_i && alloc_set_t4_i) begin
      defer_pair_q[alloc_idx_t4_i] <= {port_t4_i, id_t4_i};
    end
  end

  assign retire_pair = defer_pair_q[retire_idx_i];
  assign defer_due = retire_i && fill_ok_q[retire_idx_i]
      && (defer_set_q[retire_idx_i] || defer_clear_q[retire_idx_i]);

  // Pending deferred set of the pair in T2, corrected in T3 by the sets
  // recorded from T4 and T5
  logic pair_pending_t2;
  logic pair_pending_t3_q;
  logic defer_set_t5_q;
  logic defer_pair_eq_t3_q;

  always_comb begin
    pair_pending_t2 = 1'b0;
    for (int unsigned entry = 0; entry < KN_MSHRS; entry++) begin
      if (set_pending_q[entry] && (defer_pair_q[entry] == {port_t2_i, id_t2_i})) begin
        pair_pending_t2 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_pending_t3_q <= 1'b0;
      defer_set_t5_q <= 1'b0;
    end else begin
      pair_pending_t3_q <= pair_pending_t2;
      defer_set_t5_q <= alloc_t4_i && alloc_set_t4_i;
    end
  end

  // The set recorded from T4 is in T5 when the operation now in T2 is in T3
  always_ff @(posedge clk_i) begin
    defer_pair_eq_t3_q <= {port_t4_i, id_t4_i} == {port_t2_i, id_t2_i};
  end

  // One set of line and pair compares, made in T2. A deferred update due
  // at a retirement takes the compares from the operation then in T2 and
  // follows it down the pipe to the T4 slot. That operation reaches T3 with
  // its lookup lost, so busy_t3_o makes T3 replay it if it depends on the
  // monitors, and the T4 slot in the next cycle is the deferred update's.
  logic [KN_LINE_W-1:0] compare_line_t2;
  logic [PairW-1:0] compare_pair_t2;
  logic [KN_EXCL_MONS-1:0] line_eq_t2;
  logic [KN_EXCL_MONS-1:0] pair_eq_t2;

  assign compare_line_t2 = defer_due ? retire_line_i : line_t2_i;
  assign compare_pair_t2 = defer_due ? retire_pair : {port_t2_i, id_t2_i};

  always_comb begin
    for (int unsigned mon = 0; mon < KN_EXCL_MONS; mon++) begin
      line_eq_t2[mon] = line_q[mon] == compare_line_t2;
      pair_eq_t2[mon] = {port_q[mon], id_q[mon]} == compare_pair_t2;
    end
  end

  // Deferred update in T3, then in the T4 slot
  logic defer_t3_q;
  logic defer_set_t3_q;
  logic defer_clear_t3_q;
  logic [KN_LINE_W-1:0] defer_line_t3_q;
  logic [PairW-1:0] defer_pair_t3_q;
  logic apply_q;
  logic apply_set_q;
  logic apply_clear_q;
  logic [KN_LINE_W-1:0] apply_line_q;
  logic [PairW-1:0] apply_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_t3_q <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      defer_t3_q <= defer_due;
      apply_q <= defer_t3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (defer_due) begin
      defer_set_t3_q   <= defer_set_q[retire_idx_i];
      defer_clear_t3_q <= defer_clear_q[retire_idx_i];
      defer_line_t3_q  <= retire_line_i;
      defer_pair_t3_q  <= retire_pair;
    end
    if (defer_t3_q) begin
      apply_set_q   <= defer_set_t3_q;
      apply_clear_q <= defer_clear_t3_q;
      apply_line_q  <= defer_line_t3_q;
      apply_pair_q  <= defer_pair_t3_q;
    end
  end

  assign busy_t3_o = defer_t3_q;

  // Compare vectors of the item in T3 (the operation or a deferred update),
  // corrected by the set now in T5, which the T2 compares did not see
  logic [KN_EXCL_MONS-1:0] line_eq_t3_q;
  logic [KN_EXCL_MONS-1:0] pair_eq_t3_q;

  always_ff @(posedge clk_i) begin
    line_eq_t3_q <= line_eq_t2;
    pair_eq_t3_q <= pair_eq_t2;
  end

  // T5 record of the update made last cycle, with its line and pair already
  // compared with those of the items now in T3 and T4
  logic set_t5_q;
  logic [KN_EXCL_MONS-1:0] take_t5_q;
  logic t5_line_eq_t3_q;
  logic t5_pair_eq_t3_q;
  logic t5_line_eq_t4_q;
  logic t5_pair_eq_t4_q;

  logic [KN_EXCL_MONS-1:0] line_eq_t3;
  logic [KN_EXCL_MONS-1:0] pair_eq_t3;

  always_comb begin
    line_eq_t3 = line_eq_t3_q;
    pair_eq_t3 = pair_eq_t3_q;
    if (set_t5_q) begin
      line_eq_t3 = (line_eq_t3_q & ~take_t5_q) | (t5_line_eq_t3_q ? take_t5_q : '0);
      pair_eq_t3 = (pair_eq_t3_q & ~take_t5_q) | (t5_pair_eq_t3_q ? take_t5_q : '0);
    end
  end

  logic [KN_EXCL_MONS-1:0] line_eq_t4_q;
  logic [KN_EXCL_MONS-1:0] pair_eq_t4_q;

  always_ff @(posedge clk_i) begin
    line_eq_t4_q <= line_eq_t3;
    pair_eq_t4_q <= pair_eq_t3;
  end

  // Line and pair compares of the deferred update with the operation in T3,
  // made a cycle ahead
  logic apply_line_eq_t3_q;
  logic apply_pair_eq_t3_q;
  logic op_pair_eq_t3_q;

  always_ff @(posedge clk_i) begin
    apply_line_eq_t3_q <= defer_line_t3_q == line_t2_i;
    apply_pair_eq_t3_q <= defer_pair_t3_q == {port_t2_i, id_t2_i};
    op_pair_eq_t3_q <= {port_t3_i, id_t3_i} == {port_t2_i, id_t2_i};
  end

  assign pair_busy_t3_o = pair_pending_t3_q || (alloc_t4_i && alloc_set_t4_i && op_pair_eq_t3_q)
      || (defer_set_t5_q && defer_pair_eq_t3_q);

  // Update in the T4 slot: the deferred one or the operation's own. Both at
  // once means a set followed by a clear of the same line.
  logic set_t4;
  logic clear_t4;
  logic [KN_LINE_W-1:0] line_t4;
  logic [KN_PORT_W-1:0] port_t4;
  logic [KN_ID_W-1:0] id_t4;
  logic same_line_t4;
  logic pair_eq_t4;

  always_comb begin
    set_t4 = set_t4_i;
    clear_t4 = clear_t4_i;
    line_t4 = line_t4_i;
    port_t4 = port_t4_i;
    id_t4 = id_t4_i;
    same_line_t4 = same_line_t4_i;
    pair_eq_t4 = op_pair_eq_t3_q;
    if (apply_q) begin
      set_t4 = apply_set_q;
      clear_t4 = apply_clear_q;
      line_t4 = apply_line_q;
      {port_t4, id_t4} = apply_pair_q;
      same_line_t4 = by_line_t3_i && apply_line_eq_t3_q;
      pair_eq_t4 = apply_pair_eq_t3_q;
    end
  end

  // Compare vectors of the T4 update, corrected by the set now in T5
  logic [KN_EXCL_MONS-1:0] on_line_t4;
  logic [KN_EXCL_MONS-1:0] pair_t4;

  always_comb begin
    on_line_t4 = line_eq_t4_q;
    pair_t4 = pair_eq_t4_q;
    if (set_t5_q) begin
      on_line_t4 = (line_eq_t4_q & ~take_t5_q) | (t5_line_eq_t4_q ? take_t5_q : '0);
      pair_t4 = (pair_eq_t4_q & ~take_t5_q) | (t5_pair_eq_t4_q ? take_t5_q : '0);
    end
    on_line_t4 = on_line_t4 & valid_q;
    pair_t4 = pair_t4 & valid_q;
  end

  // Entry that a set takes
  logic [KN_EXCL_MONS-1:0] oldest;
  logic [KN_EXCL_MONS-1:0] take;

  always_comb begin
    for (int unsigned mon = 0; mon < KN_EXCL_MONS; mon++) begin
      oldest[mon] = rank_q[mon] == '0;
    end
  end

  // A pair holds at most one entry, because a set reuses the pair's own, so
  // pair_t4 is the entry itself and needs no search. The search over the
  // free entries and the oldest reads flops only.
  logic [KN_EXCL_MONS-1:0] spare;

  assign spare = (valid_q != '1) ? ~valid_q : oldest;
  assign take  = (pair_t4 != '0) ? pair_t4 : (spare & ~(spare - 1'b1));

  // T5 copy of the update, and its compares with the items that will be in
  // T3 and T4 next cycle
  logic [KN_LINE_W-1:0] line_t4_next;
  logic [PairW-1:0] pair_t4_next;

  assign line_t4_next = defer_t3_q ? defer_line_t3_q : line_t3_i;
  assign pair_t4_next = defer_t3_q ? defer_pair_t3_q : {port_t3_i, id_t3_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_t5_q <= 1'b0;
    end else begin
      set_t5_q <= set_t4;
    end
  end

  always_ff @(posedge clk_i) begin
    take_t5_q <= take;
    t5_line_eq_t3_q <= line_t4 == compare_line_t2;
    t5_pair_eq_t3_q <= {port_t4, id_t4} == compare_pair_t2;
    t5_line_eq_t4_q <= line_t4 == line_t4_next;
    t5_pair_eq_t4_q <= {port_t4, id_t4} == pair_t4_next;
  end

  // T2 lookup with the update now in the T4 slot applied, which is in T5
  // when the lookup reaches T3. For a deferred update the line compare is
  // made against the item that follows it, as it is for the others.
  logic same_line_slot_t2;
  logic [KN_EXCL_MONS-1:0] match_t2;

  assign same_line_slot_t2 = apply_q ? (by_line_t2_i && (line_t4 == compare_line_t2))
      : same_line_t4_t2_i;

  always_comb begin
    match_t2 = valid_q & line_eq_t2 & pair_eq_t2;
    if (clear_t4 && same_line_slot_t2) begin
      match_t2 = '0;
    end
    if (set_t4) begin
      match_t2 = match_t2 & ~take;
      if (!clear_t4 && ({port_t4, id_t4} == compare_pair_t2) && same_line_slot_t2) begin
        match_t2 = match_t2 | take;
      end
    end
  end

  // The lookup is registered here rather than in kn_tagpipe, because a
  // deferred update makes it depend on the retirement inputs in the same
  // cycle. The register is reset, since the T3 check is read from it.
  logic [KN_EXCL_MONS-1:0] match_t3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_t3_q <= '0;
    end else begin
      match_t3_q <= match_t2;
    end
  end

  // Check: apply the T4 update to the lookup
  logic [KN_EXCL_MONS-1:0] after_t4;

  always_comb begin
    after_t4 = match_t3_q;
    if (clear_t4 && same_line_t4) begin
      after_t4 = '0;
    end
    if (set_t4) begin
      after_t4 = after_t4 & ~take;
      if (!clear_t4 && pair_eq_t4 && same_line_t4) begin
        after_t4 = after_t4 | take;
      end
    end
  end

  assign excl_ok_t3_o = after_t4 != '0;

  // Commit
  logic [KN_EXCL_MONS-1:0] cleared;
  logic [KN_EXCL_MONS-1:0] taken;

  assign cleared = clear_t4 ? on_line_t4 : '0;
  assign taken   = (set_t4 && !clear_t4) ? take : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (set_t4 || clear_t4) begin
      valid_q <= (valid_q & ~cleared & ~((set_t4 && clear_t4) ? take : '0)) | taken;
    end
  end

  logic [RankW-1:0] set_index;

  always_comb begin
    set_index = '0;
    for (int unsigned mon = 0; mon < KN_EXCL_MONS; mon++) begin
      if (take[mon]) begin
        set_index = RankW'(mon);
      end
    end
  end

  for (genvar mon = 0; mon < KN_EXCL_MONS; mon++) begin : g_mon
    always_ff @(posedge clk_i) begin
      if (set_t4 && take[mon]) begin
        port_q[mon] <= port_t4;
        id_q[mon]   <= id_t4;
        line_q[mon] <= line_t4;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rank_q[mon] <= RankW'(mon);
      end else if (set_t4) begin
        if (take[mon]) begin
          rank_q[mon] <= '1;
        end else if (rank_q[mon] > rank_q[set_index]) begin
          rank_q[mon] <= rank_q[mon] - 1'b1;
        end
      end
    end
  end

endmodule
