// Types local to the tag pipeline and its replacement, stash and monitor units
package kn_tagpipe_pkg;
  import kn_pkg::*;

  // Tag entry in codeword order (valid is bit 0). The tag field is sized for
  // the smallest set count, and only its low bits are stored.
  typedef struct packed {
    logic [KN_LINE_W-1:0] tag;
    logic [KN_PART_W-1:0] part;
    logic                 stash;
    logic                 dirty;
    logic                 valid;
  } kn_tp_entry_t;

  localparam int unsigned KN_TP_STATE_W = KN_PART_W + 3;

  // Copy of the fields that the occupancy counters read, stored beside each
  // tag entry under a SECDED code of its own (valid is bit 0)
  typedef struct packed {
    logic [KN_PART_W-1:0] part;
    logic                 stash;
    logic                 valid;
  } kn_tp_copy_t;

  localparam int unsigned KN_TP_COPY_W = $bits(kn_tp_copy_t);
  localparam int unsigned KN_TP_RRIP_W = KN_WAYS * KN_RRPV_W;
  localparam int unsigned KN_TP_STAT_W = 48;

  // Resources that a replayed operation can hold a reservation on
  typedef enum logic [1:0] {
    KN_RSV_MSHR = 2'd0,
    KN_RSV_WB   = 2'd1,
    KN_RSV_MTRK = 2'd2
  } kn_rsv_e;

  localparam int unsigned KN_RSV_NUM = 3;

  // Replay-queue entry
  typedef struct packed {
    kn_pipe_op_t op;
    kn_replay_e  cause;
  } kn_tp_replay_t;

  // Partition table row. The stash quotas are kept in flops in kn_repl.
  typedef struct packed {
    logic [KN_WAYS-1:0]    way_mask;
    logic [KN_QUOTA_W-1:0] quota;
  } kn_tp_part_t;

  // Outcome of T3, registered into T4 and kept in T5 and T6 for the
  // corrections of younger operations
  typedef struct packed {
    logic                    valid;
    logic                    commit;
    logic                    replay;
    kn_replay_e              cause;
    logic                    port_op;
    // tag and RRIP writes
    logic [KN_WAYS-1:0]      tag_we;
    logic                    rrip_we;
    logic [KN_TP_RRIP_W-1:0] rrip;
    // MSHR
    logic                    mshr_alloc;
    kn_mshr_alloc_t          alloc;
    logic                    mshr_append;
    logic [KN_MSHR_W-1:0]    mshr_idx;
    logic                    sec_excl;
    // memory write, forwarding pin
    logic                    mem_alloc;
    logic [KN_LINE_W-1:0]    mem_line;
    logic [KN_PART_W-1:0]    mem_part;
    logic                    fwd_pin;
    logic [KN_WB_W-1:0]      fwd_idx;
    // responses
    logic                    rsp_reserve;
    logic                    ack_reserve;
    logic                    ack_now;
    kn_resp_e                ack_resp;
    logic                    wdb_free;
    logic                    miss_token;
    // exclusive monitors, now or when the fill is good
    logic                    mon_set;
    logic                    mon_clear;
    logic                    mon_defer_set;
    logic                    mon_defer_clear;
    // counters
    logic                    occ_inc;
    logic [KN_PART_W-1:0]    occ_inc_part;
    logic                    occ_dec0;
    logic [KN_PART_W-1:0]    occ_dec0_part;
    logic                    occ_dec1;
    logic [KN_PART_W-1:0]    occ_dec1_part;
    logic                    stash_inc;
    logic [KN_PART_W-1:0]    stash_inc_part;
    logic                    stash_dec0;
    logic [KN_PART_W-1:0]    stash_dec0_part;
    logic                    stash_dec1;
    logic [KN_PART_W-1:0]    stash_dec1_part;
    logic                    count_hit;
    logic                    count_miss;
    // T5 issue
    logic                    data_valid;
    kn_dop_e                 dop;
    logic [KN_WAY_W-1:0]     way;
    logic                    victim;
    logic                    ack_late;
    logic                    excl_ok;
    logic                    fix_tag;
    // maintenance and fill-error invalidation
    logic                    maint_commit;
    logic                    maint_replay;
    logic                    inval_done;
    // tag errors found by the lookup
    logic [KN_WAYS-1:0]      err_ce;
    logic [KN_WAYS-1:0]      err_ue;
  } kn_tp_dec_t;

  // Decision parts found in T2 and registered into T3. The table answers
  // already hold the commits that are in T5 and T6 when the operation is in
  // T3, so that T3 corrects them by the commit in T4 only. The room flags
  // are indexed by an allocation in T4 and by a reservation for another
  // waiter.
  typedef struct packed {
    // request class
    logic                 port_op;
    logic                 read;
    logic                 write;
    logic                 atomic;
    logic                 maint_line;
    logic                 maint_clean;
    logic                 maint_inval;
    logic                 scrub;
    logic                 ecc_fix;
    logic                 fill_inval;
    logic                 no_alloc_hint;
    logic [KN_RRPV_W-1:0] insert_rrpv;
    // stash policy
    logic                 stash;
    logic                 alloc_wanted;
    logic                 stash_clear_ok;
    // MSHR
    logic                 mshr_hit;
    logic [KN_MSHR_W-1:0] mshr_idx;
    logic                 mshr_no_alloc;
    logic                 mshr_wr_reserved;
    logic                 mshr_merging;
    logic                 sec_full;
    logic                 sec_full_append;
    // write-back and write tracking
    logic                 wb_hit;
    logic                 trk_hit;
    logic                 fwd;
    logic [1:0][1:0]      wb_room;
    logic [1:0][1:0]      trk_room;
    // RMW locks and per-line order
    logic [KN_WAYS-1:0]   locked;
    logic                 order_replay;
    // walk command and the scope of the operation's own way
    kn_maint_scope_e      maint_scope;
    logic [KN_PART_W-1:0] maint_part;
    logic [KN_LINE_W-1:0] maint_base;
    logic [KN_LINE_W:0]   maint_end;
    logic                 maint_in_scope;
  } kn_tp_prep_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Tag-pipeline operations that carry a line address
  function automatic logic kn_op_by_line(input kn_pipe_op_t op);
    return (op.op inside {KN_OP_READ, KN_OP_WRITE, KN_OP_ATOMIC})
        || ((op.op inside {KN_OP_CLEAN, KN_OP_INVAL, KN_OP_CLEAN_INVAL}) && !op.by_way);
  endfunction

  function automatic logic kn_op_port(input kn_pipe_op_t op);
    return op.op inside {KN_OP_READ, KN_OP_WRITE, KN_OP_ATOMIC};
  endfunction

  // Lowest way of a set as a one-hot vector, and the index of a one-hot
  // vector, written as OR trees so that no priority chain is built
  function automatic logic [KN_WAYS-1:0] kn_first_way(input logic [KN_WAYS-1:0] ways);
    logic [KN_WAYS-1:0] first;
    logic lower;
    lower = 1'b0;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      first[way] = ways[way] && !lower;
      lower = lower || ways[way];
    end
    return first;
  endfunction

  function automatic logic [KN_WAY_W-1:0] kn_way_index(input logic [KN_WAYS-1:0] onehot);
    logic [KN_WAY_W-1:0] index;
    index = '0;
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (onehot[way]) index = index | KN_WAY_W'(way);
    end
    return index;
  endfunction

  // A walk by range covers lines base to end - 1, wrapping past the top of
  // the line address space when end has its carry set
  function automatic logic kn_in_range(input logic [KN_LINE_W-1:0] line,
                                       input logic [KN_LINE_W-1:0] base,
                                       input logic [KN_LINE_W:0] range_end);
    if (range_end[KN_LINE_W]) begin
      return (line >= base) || (line < range_end[KN_LINE_W-1:0]);
    end
    return (line >= base) && (line < range_end[KN_LINE_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
