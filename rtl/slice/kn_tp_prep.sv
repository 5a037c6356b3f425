// T2 half of the tag-pipeline decision. The commits that are in T4 and T5
// now will be in T5 and T6 when this operation reaches T3, so we apply them
// to the MSHR, write-back, tracking, lock and order answers here, and T3
// only corrects by the commit then in T4. We also decode the request, apply
// the stash policy and compare the free counts, so that T3 reads flags.
module kn_tp_prep
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned TAG_W = KN_LINE_W - SET_W
) (
    // Operation in T2, and the walk command, whose operation code comes with
    // each walk operation
    input kn_pipe_op_t   op_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_maint_cmd_t maint_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag entries of T2 and ways off (only the entry of the operation's own
    // way is read)
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_tp_entry_t [KN_WAYS-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [KN_WAYS-1:0] way_off_i,

    // Commit records now in T4 and T5, with the MSHR index of the one in T4,
    // of which a few fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        t4_valid_i,
    input kn_pipe_op_t                 op_t4_i,
    input kn_tp_dec_t                  dec_t4_i,
    input logic        [KN_MSHR_W-1:0] mshr_idx_t4_i,
    input logic                        t5_valid_i,
    input kn_pipe_op_t                 op_t5_i,
    input kn_tp_dec_t                  dec_t5_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Per-line order: older replay-queue entry, older replay picked behind
    // this operation, and the operation in T4 older than this one
    input logic queue_match_i,
    input logic behind_older_i,
    input logic older_t4_i,

    // MSHR answer
    input logic                 mshr_hit_i,
    input logic [KN_MSHR_W-1:0] mshr_idx_i,
    input logic                 mshr_no_alloc_i,
    input logic                 mshr_wr_reserved_i,
    input logic                 mshr_merging_i,
    input logic                 mshr_sec_full_i,
    input logic [   KN_SEC_W:0] mshr_sec_count_i,

    // Write-back and tracking answer and free counts
    input logic               mem_wb_hit_i,
    input logic               mem_wb_fwd_i,
    input logic               mem_trk_hit_i,
    input logic [  KN_WB_W:0] mem_wb_free_count_i,
    input logic [KN_MTRK_W:0] mem_trk_free_count_i,

    // RMW locks
    input logic [KN_WAYS-1:0] locked_i,

    output kn_tp_prep_t prep_o
);

  logic [SET_W-1:0] set;

  assign set = op_i.line[SET_W-1:0];

  function automatic logic same_line(input kn_pipe_op_t a, input kn_pipe_op_t b);
    return kn_op_by_line(a) && kn_op_by_line(b) && (a.line == b.line);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads only the issue fields of a commit record
  function automatic logic rmw_issue(input kn_tp_dec_t dec);
    return dec.data_valid && (dec.dop inside {KN_DOP_RMW, KN_DOP_ECC_FIX});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic line_t5;
  logic set_t5;
  logic set_t6;

  assign line_t5 = t4_valid_i && same_line(op_t4_i, op_i);
  assign set_t5  = t4_valid_i && (op_t4_i.line[SET_W-1:0] == set);
  assign set_t6  = t5_valid_i && (op_t5_i.line[SET_W-1:0] == set);

  // Request class
  kn_tp_prep_t prep;

  always_comb begin
    prep = '0;
    prep.port_op = kn_op_port(op_i);
    prep.read = op_i.op == KN_OP_READ;
    prep.write = op_i.op == KN_OP_WRITE;
    prep.atomic = op_i.op == KN_OP_ATOMIC;
    prep.maint_line = op_i.op inside {KN_OP_CLEAN, KN_OP_INVAL, KN_OP_CLEAN_INVAL};
    prep.maint_clean = op_i.op inside {KN_OP_CLEAN, KN_OP_CLEAN_INVAL};
    prep.maint_inval = op_i.op inside {KN_OP_INVAL, KN_OP_CLEAN_INVAL};
    prep.scrub = op_i.op == KN_OP_SCRUB;
    prep.ecc_fix = op_i.op == KN_OP_ECC_FIX;
    prep.fill_inval = op_i.op == KN_OP_FILL_INVAL;
    prep.no_alloc_hint = op_i.hint == KN_HINT_NO_ALLOC;
    unique case (op_i.hint)
      KN_HINT_RETAIN: prep.insert_rrpv = 2'd0;
      KN_HINT_STREAM: prep.insert_rrpv = 2'd3;
      default: prep.insert_rrpv = 2'd2;
    endcase

    // MSHR answer with the commit that will be in T5
    prep.mshr_hit = mshr_hit_i;
    prep.mshr_idx = mshr_idx_i;
    prep.mshr_no_alloc = mshr_no_alloc_i;
    prep.mshr_wr_reserved = mshr_wr_reserved_i;
    prep.mshr_merging = mshr_merging_i;
    prep.sec_full = mshr_sec_full_i || (mshr_sec_count_i >= (KN_SEC_W + 1)'(KN_SEC_MAX));
    prep.sec_full_append = mshr_sec_full_i || (mshr_sec_count_i >= (KN_SEC_W + 1)'(KN_SEC_MAX - 1));
    if (line_t5 && dec_t4_i.mshr_alloc) begin
      prep.mshr_hit = 1'b1;
      prep.mshr_idx = mshr_idx_t4_i;
      prep.mshr_no_alloc = dec_t4_i.alloc.no_alloc;
      prep.mshr_wr_reserved = dec_t4_i.alloc.wr_reserved;
      prep.mshr_merging = 1'b0;
      prep.sec_full = 1'b0;
      prep.sec_full_append = KN_SEC_MAX <= 2;
    end else if (line_t5 && dec_t4_i.mshr_append) begin
      prep.sec_full = prep.sec_full_append;
      prep.sec_full_append = mshr_sec_full_i
          || (mshr_sec_count_i >= (KN_SEC_W + 1)'(KN_SEC_MAX - 2));
    end

    // Write-back and tracking with the memory write that will be in T5. A
    // fresh entry is never forwarded from, so the miss waits for its B.
    prep.wb_hit = mem_wb_hit_i;
    prep.trk_hit = mem_trk_hit_i;
    prep.fwd = mem_wb_fwd_i;
    if (dec_t4_i.mem_alloc && (dec_t4_i.mem_line == op_i.line)) begin
      prep.wb_hit = 1'b1;
      prep.trk_hit = 1'b1;
      prep.fwd = 1'b0;
    end

    // RMW locks of the issues that will be in T5 and T6
    prep.locked = locked_i;
    if (set_t5 && rmw_issue(dec_t4_i)) prep.locked[dec_t4_i.way] = 1'b1;
    if (set_t6 && rmw_issue(dec_t5_i)) prep.locked[dec_t5_i.way] = 1'b1;

    // Behind an older queue entry or replay, or behind an older operation
    // that will replay from T5
    prep.order_replay = queue_match_i || behind_older_i
        || (line_t5 && older_t4_i && dec_t4_i.replay);
  end

  // Free write-back and tracking entries, less the one that the commit in T5
  // takes, compared for each case of T3
  logic [KN_WB_W:0] wb_free;
  logic [KN_MTRK_W:0] trk_free;
  logic [1:0][1:0] wb_room;
  logic [1:0][1:0] trk_room;

  assign wb_free  = mem_wb_free_count_i - (KN_WB_W + 1)'(dec_t4_i.mem_alloc);
  assign trk_free = mem_trk_free_count_i - (KN_MTRK_W + 1)'(dec_t4_i.mem_alloc);

  always_comb begin
    for (int unsigned alloc = 0; alloc < 2; alloc++) begin
      for (int unsigned reserved = 0; reserved < 2; reserved++) begin
        wb_room[alloc][reserved] = (wb_free - (KN_WB_W + 1)'(alloc)) > (KN_WB_W + 1)'(reserved);
        trk_room[alloc][reserved] = (trk_free - (KN_MTRK_W + 1)'(alloc))
            > (KN_MTRK_W + 1)'(reserved);
      end
    end
  end

  // Stash policy
  logic stash;
  logic alloc_ok;
  logic clear_ok;

  kn_stash u_stash (
      .op_t2_i      (op_i),
      .stash_t2_o   (stash),
      .alloc_ok_t2_o(alloc_ok),
      .clear_ok_t2_o(clear_ok)
  );

  // Walk command and the scope of the way named by a walk by set and way.
  // kn_maint holds the command from before its first operation until the
  // last one has committed.
  // Only the tag and partition of the entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  kn_tp_entry_t own_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KN_LINE_W:0] maint_end;
  logic maint_in_scope;

  assign own_entry = way_off_i[op_i.way] ? '0 : entry_i[op_i.way];
  assign maint_end = {1'b0, maint_cmd_i.base} + {1'b0, maint_cmd_i.lines};

  always_comb begin
    unique case (maint_cmd_i.scope)
      KN_MSCOPE_PART: maint_in_scope = own_entry.part == maint_cmd_i.part;
      KN_MSCOPE_RANGE:
      maint_in_scope = kn_in_range({own_entry.tag[TAG_W-1:0], set}, maint_cmd_i.base, maint_end);
      default: maint_in_scope = 1'b1;
    endcase
  end

  always_comb begin
    prep_o = prep;
    prep_o.wb_room = wb_room;
    prep_o.trk_room = trk_room;
    prep_o.stash = stash;
    prep_o.alloc_wanted = prep.write ? alloc_ok : !prep.no_alloc_hint;
    prep_o.stash_clear_ok = clear_ok;
    prep_o.maint_scope = maint_cmd_i.scope;
    prep_o.maint_part = maint_cmd_i.part;
    prep_o.maint_base = maint_cmd_i.base;
    prep_o.maint_end = maint_end;
    prep_o.maint_in_scope = maint_in_scope;
  end

endmodule
