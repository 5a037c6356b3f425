// T3 decision of the tag pipeline. It takes the request class and stash
// policy found in T2 (kn_tp_prep) and the lookups as corrected by
// kn_tp_correct, takes the victim from kn_repl and produces the commit record
// for T4 together with the new tag entries. Hazards and missing resources end
// in a replay.
module kn_tp_decide
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned TAG_W = KN_LINE_W - SET_W
) (
    // Operation in T3 and its decision parts from T2, of which the fields
    // that the decision needs are read
    input logic        valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_pipe_op_t op_i,
    input kn_tp_prep_t prep_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stash quota reached by each partition, with the commit now in T4
    // counted (kn_repl), and the partition of each way, taken from the
    // registered entries apart from the corrected ones below
    input logic [KN_PARTS-1:0]                stash_full_i,
    input logic [ KN_WAYS-1:0][KN_PART_W-1:0] stash_way_part_i,

    // Corrected lookups
    input kn_tp_entry_t [     KN_WAYS-1:0] entry_i,
    input logic         [     KN_WAYS-1:0] ce_i,
    input logic         [     KN_WAYS-1:0] ue_i,
    input logic         [     KN_WAYS-1:0] hit_i,
    input logic         [     KN_WAYS-1:0] pending_i,
    input logic         [     KN_WAYS-1:0] ue_lost_i,
    input logic                            repair_left_i,
    input kn_tp_copy_t                     lost_copy_i,
    input logic         [KN_TP_RRIP_W-1:0] rrip_i,
    input logic                            mshr_hit_i,
    input logic         [   KN_MSHR_W-1:0] mshr_idx_i,
    input logic                            mshr_no_alloc_i,
    input logic                            mshr_wr_reserved_i,
    input logic                            mshr_merging_i,
    input logic                            sec_full_i,
    input logic                            trk_hit_i,
    input logic                            wb_hit_i,
    input logic                            fwd_i,
    input logic         [     KN_WB_W-1:0] fwd_idx_i,
    input logic         [     KN_WAYS-1:0] locked_i,
    input logic                            order_replay_i,
    input logic                            maint_in_scope_i,
    input logic                            mshr_avail_i,
    input logic                            wb_avail_i,
    input logic                            trk_avail_i,
    input logic                            rsp_avail_i,
    input logic                            ack_avail_i,
    input logic                            excl_ok_i,

    // Ways off or being rewritten, and no room for an error record
    input logic [KN_WAYS-1:0] way_off_i,
    input logic               err_full_i,

    // A deferred monitor update took this operation's monitor lookup and
    // takes the next T4 slot
    input logic mon_busy_i,
    input logic excl_pair_busy_i,

    // Victim choice in kn_repl
    input logic                    repl_alloc_i,
    input logic                    repl_evict_i,
    input logic [    KN_WAY_W-1:0] repl_way_i,
    input logic [KN_TP_RRIP_W-1:0] repl_rrip_i,

    // Result
    output kn_tp_dec_t                 dec_o,
    output kn_tp_entry_t [KN_WAYS-1:0] entry_o
);

  logic [SET_W-1:0] set;
  logic [KN_LINE_W-1:0] tag;
  kn_tp_entry_t [KN_WAYS-1:0] entry;
  logic [KN_WAYS-1:0] ce;
  logic [KN_WAYS-1:0] ue;
  logic [KN_WAYS-1:0] hit;
  logic [KN_WAYS-1:0] pending;
  logic [KN_WAYS-1:0] ue_lost;
  logic [KN_TP_RRIP_W-1:0] rrip;
  logic [KN_WAYS-1:0] locked;
  logic ue_error;
  logic fill_inval;

  assign set = op_i.line[SET_W-1:0];
  assign tag = op_i.line >> SET_W;
  assign entry = entry_i;
  assign ce = ce_i;
  assign ue = ue_i;
  assign hit = hit_i;
  assign pending = pending_i;
  assign ue_lost = ue_lost_i;
  assign ue_error = ue_lost != '0;
  assign rrip = rrip_i;
  assign locked = locked_i;
  assign fill_inval = prep_i.fill_inval;

  // Corrected lookups under their short names
  logic mshr_hit;
  logic [KN_MSHR_W-1:0] mshr_idx;
  logic mshr_no_alloc;
  logic mshr_wr_reserved;
  logic mshr_merging;
  logic sec_full;
  logic wb_hit;
  logic trk_hit;
  logic fwd;
  logic order_replay;
  logic mshr_avail;
  logic wb_avail;
  logic trk_avail;
  logic rsp_avail;
  logic ack_avail;

  assign mshr_hit = mshr_hit_i;
  assign mshr_idx = mshr_idx_i;
  assign mshr_no_alloc = mshr_no_alloc_i;
  assign mshr_wr_reserved = mshr_wr_reserved_i;
  assign mshr_merging = mshr_merging_i;
  assign sec_full = sec_full_i;
  assign wb_hit = wb_hit_i;
  assign trk_hit = trk_hit_i;
  assign fwd = fwd_i;
  assign order_replay = order_replay_i;
  assign mshr_avail = mshr_avail_i;
  assign wb_avail = wb_avail_i;
  assign trk_avail = trk_avail_i;
  assign rsp_avail = rsp_avail_i;
  assign ack_avail = ack_avail_i;


  // Hit way
  logic hit_any;
  logic [KN_WAY_W-1:0] hit_way;
  // Only the state bits of the hit entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  kn_tp_entry_t hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hit_way   = kn_way_index(kn_first_way(hit & ~ue_lost));

  assign hit_any   = (hit & ~ue_lost) != '0;
  assign hit_entry = entry[hit_way];

  // Stash quota of each way's partition, selected beside the hit compare
  logic [KN_WAYS-1:0] stash_full_way;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      stash_full_way[way] = stash_full_i[stash_way_part_i[way]];
    end
  end

  // Stash bit of a hit outside a pending line. A stash hit is charged to the
  // line's partition, so it is that partition's stash quota that counts.
  logic stash_hit;
  logic stash_set_bit;
  logic stash_clear_bit;

  assign stash_hit = hit_any && !mshr_hit;
  assign stash_set_bit = stash_hit && prep_i.stash && !stash_full_way[hit_way] && !hit_entry.stash;
  assign stash_clear_bit = stash_hit && prep_i.stash_clear_ok && hit_entry.stash;

  // Request class
  logic read;
  logic write;
  logic atomic;
  logic maint_line;
  logic no_alloc_hint;

  assign read = prep_i.read;
  assign write = prep_i.write;
  assign atomic = prep_i.atomic;
  assign maint_line = prep_i.maint_line;
  assign no_alloc_hint = prep_i.no_alloc_hint;

  // Decision
  logic need_mshr;
  logic need_mem;
  logic need_rsp;
  logic need_ack;
  kn_replay_e hazard;
  kn_tp_dec_t dec;
  kn_tp_entry_t [KN_WAYS-1:0] new_entry;
  logic [KN_WAYS-1:0] change_we;
  logic [KN_WAYS-1:0] fix_we;
  logic [KN_WAY_W-1:0] act_way;
  kn_tp_entry_t act_entry;
  logic excl_fail;
  logic alloc_wanted;
  logic maint_clean;
  logic maint_inval;
  logic err_hold;

  // Errors found with no room for their record: the lookup is replayed and
  // leaves nothing behind, and finds the errors again when it returns
  assign err_hold = err_full_i && !fill_inval && ((ce | ue) != '0);

  assign maint_clean = prep_i.maint_clean;
  assign maint_inval = prep_i.maint_inval;
  assign excl_fail = write && op_i.excl && !excl_ok_i;
  assign alloc_wanted = prep_i.alloc_wanted && !(prep_i.stash && stash_full_i[op_i.part]);
  assign act_way = op_i.by_way ? op_i.way : hit_way;
  assign act_entry = entry[act_way];

  // A walk by set and way acts only on lines inside its command's scope
  logic maint_in_scope;

  assign maint_in_scope = maint_in_scope_i;

  // An operation by set and way that lands on a lost way leaves it to the
  // invalidation below, because the codeword gives no line to clean and no
  // partition to count
  logic act_lost;

  assign act_lost = op_i.by_way && ue_lost[act_way];

  always_comb begin
    dec = '0;
    new_entry = entry;
    change_we = '0;
    need_mshr = 1'b0;
    need_mem = 1'b0;
    need_rsp = 1'b0;
    need_ack = 1'b0;
    hazard = KN_RPL_NONE;
    dec.valid = valid_i;
    dec.port_op = prep_i.port_op;
    dec.rrip = rrip;
    dec.way = act_way;
    dec.ack_resp = KN_RESP_OKAY;

    if (err_hold) begin
      hazard = KN_RPL_ERR_FULL;
    end else if (repair_left_i) begin
      // Ways still to be rebuilt or invalidated: replayed at once for the next
      hazard = KN_RPL_ERR_FULL;
    end else if (prep_i.port_op) begin
      if (order_replay) begin
        hazard = KN_RPL_ORDER;
      end else if (ue_error) begin
        // Uncorrectable tag elsewhere in the set: answered with SLVERR
        if (read) begin
          need_rsp = 1'b1;
          dec.rsp_reserve = 1'b1;
          dec.data_valid = 1'b1;
          dec.dop = KN_DOP_READ;
          dec.fix_tag = 1'b1;
        end else begin
          need_ack = 1'b1;
          dec.ack_reserve = 1'b1;
          dec.ack_now = 1'b1;
          dec.ack_resp = KN_RESP_SLVERR;
          dec.wdb_free = 1'b1;
        end
      end else begin
        dec.count_hit  = hit_any;
        dec.count_miss = !hit_any;
        if (mshr_hit && mshr_merging) begin
          hazard = KN_RPL_MSHR_MERGE;
        end else if (mshr_hit && op_i.excl) begin
          // An exclusive access waits until the fill of its line is done and
          // the monitor updates that depend on it are made
          hazard = KN_RPL_MSHR_MERGE;
        end else if (op_i.excl && excl_pair_busy_i) begin
          // An exclusive access of a pair waits for the pair's deferred set
          hazard = KN_RPL_MON_BUSY;
        end else if (mshr_hit && (write || atomic) && mshr_no_alloc && !mshr_wr_reserved) begin
          hazard = KN_RPL_NO_ALLOC_MSHR;
        end else if (excl_fail) begin
          // Failed exclusive write: nothing written, nothing cleared
          need_ack = 1'b1;
          dec.ack_reserve = 1'b1;
          dec.ack_now = 1'b1;
          dec.wdb_free = 1'b1;
        end else if (mshr_hit) begin
          // Secondary of a pending miss
          if (sec_full) begin
            hazard = KN_RPL_SEC_FULL;
          end else begin
            dec.mshr_append = 1'b1;
            dec.mshr_idx = mshr_idx;
            dec.mon_defer_clear = write || atomic;
            if ((write || atomic) && hit_any && !hit_entry.dirty) begin
              new_entry[hit_way].dirty = 1'b1;
              change_we[hit_way] = 1'b1;
            end
          end
        end else if (hit_any) begin
          if (!no_alloc_hint) begin
            dec.rrip_we = 1'b1;
            dec.rrip[hit_way*KN_RRPV_W+:KN_RRPV_W] = '0;
          end
          dec.data_valid = 1'b1;
          if (read) begin
            need_rsp = 1'b1;
            dec.rsp_reserve = 1'b1;
            dec.dop = KN_DOP_READ;
            dec.excl_ok = op_i.excl;
            dec.mon_set = op_i.excl;
            if (stash_clear_bit) begin
              new_entry[hit_way].stash = 1'b0;
              change_we[hit_way] = 1'b1;
              dec.stash_dec0 = 1'b1;
              dec.stash_dec0_part = hit_entry.part;
            end
          end else begin
            need_ack = 1'b1;
            dec.ack_reserve = 1'b1;
            dec.mon_clear = 1'b1;
            new_entry[hit_way].dirty = 1'b1;
            change_we[hit_way] = !hit_entry.dirty;
            if (stash_set_bit) begin
              new_entry[hit_way].stash = 1'b1;
              change_we[hit_way] = 1'b1;
              dec.stash_inc = 1'b1;
              dec.stash_inc_part = hit_entry.part;
            end
            if (write && op_i.full_line) begin
              dec.dop = KN_DOP_WRITE_FULL;
              dec.ack_now = 1'b1;
              dec.ack_resp = op_i.excl ? KN_RESP_EXOKAY : KN_RESP_OKAY;
            end else begin
              dec.dop = KN_DOP_RMW;
              dec.ack_late = 1'b1;
              dec.excl_ok = op_i.excl;
            end
          end
        end else if (alloc_wanted && repl_alloc_i) begin
          // Miss that allocates
          dec.way = repl_way_i;
          if (locked[repl_way_i]) begin
            hazard = KN_RPL_RMW_LOCK;
          end
          new_entry[repl_way_i] = '0;
          new_entry[repl_way_i].valid = 1'b1;
          new_entry[repl_way_i].tag = tag;
          new_entry[repl_way_i].part = op_i.part;
          new_entry[repl_way_i].dirty = write || atomic;
          new_entry[repl_way_i].stash = prep_i.stash;
          change_we[repl_way_i] = 1'b1;
          dec.rrip_we = 1'b1;
          dec.rrip = repl_rrip_i;
          dec.occ_inc = 1'b1;
          dec.occ_inc_part = op_i.part;
          dec.stash_inc = prep_i.stash;
          dec.stash_inc_part = op_i.part;
          dec.occ_dec0 = entry[repl_way_i].valid;
          dec.occ_dec0_part = entry[repl_way_i].part;
          dec.stash_dec0 = entry[repl_way_i].valid && entry[repl_way_i].stash;
          dec.stash_dec0_part = entry[repl_way_i].part;
          if (entry[repl_way_i].valid && entry[repl_way_i].dirty) begin
            need_mem = 1'b1;
            dec.mem_alloc = 1'b1;
            dec.mem_line = {entry[repl_way_i].tag[TAG_W-1:0], set};
            dec.mem_part = entry[repl_way_i].part;
            dec.data_valid = 1'b1;
            dec.dop = KN_DOP_VICTIM;
            dec.victim = 1'b1;
          end
          if (write && op_i.full_line) begin
            // Full line: no fetch, written over the victim
            need_ack = 1'b1;
            dec.ack_reserve = 1'b1;
            dec.ack_now = 1'b1;
            dec.ack_resp = op_i.excl ? KN_RESP_EXOKAY : KN_RESP_OKAY;
            dec.data_valid = 1'b1;
            dec.dop = KN_DOP_WRITE_FULL;
            dec.mon_clear = 1'b1;
          end else begin
            need_mshr = 1'b1;
            dec.mshr_alloc = 1'b1;
            dec.sec_excl = op_i.excl;
            dec.mon_defer_set = read && op_i.excl;
            dec.mon_defer_clear = write || atomic;
            dec.alloc.line = op_i.line;
            dec.alloc.way = repl_way_i;
            dec.alloc.part = op_i.part;
            dec.alloc.dirty = write || atomic;
            dec.alloc.stash = prep_i.stash;
            dec.alloc.fwd = fwd;
            dec.alloc.fwd_idx = fwd_idx_i;
            dec.alloc.wait_wb = trk_hit && !fwd;
            dec.fwd_pin = fwd;
            dec.fwd_idx = fwd_idx_i;
          end
        end else begin
          // Miss served without allocation, after evicting an own line when
          // the partition is above its quota or shut out of its mask
          if (alloc_wanted && repl_evict_i) begin
            dec.way = repl_way_i;
            if (locked[repl_way_i]) begin
              hazard = KN_RPL_RMW_LOCK;
            end
            new_entry[repl_way_i] = '0;
            change_we[repl_way_i] = 1'b1;
            dec.occ_dec0 = 1'b1;
            dec.occ_dec0_part = entry[repl_way_i].part;
            dec.stash_dec0 = entry[repl_way_i].stash;
            dec.stash_dec0_part = entry[repl_way_i].part;
            if (entry[repl_way_i].dirty) begin
              need_mem = 1'b1;
              dec.mem_alloc = 1'b1;
              dec.mem_line = {entry[repl_way_i].tag[TAG_W-1:0], set};
              dec.mem_part = entry[repl_way_i].part;
              dec.data_valid = 1'b1;
              dec.dop = KN_DOP_VICTIM;
              dec.victim = 1'b1;
            end
          end
          if (write) begin
            // Written around to memory
            need_mem = 1'b1;
            need_ack = 1'b1;
            dec.mem_alloc = 1'b1;
            dec.mem_line = op_i.line;
            dec.mem_part = op_i.part;
            dec.ack_reserve = 1'b1;
            dec.ack_now = 1'b1;
            dec.ack_resp = op_i.excl ? KN_RESP_EXOKAY : KN_RESP_OKAY;
            dec.data_valid = 1'b1;
            dec.dop = KN_DOP_WRITE_AROUND;
            dec.victim = 1'b0;
            dec.mon_clear = 1'b1;
          end else begin
            need_mshr = 1'b1;
            dec.mshr_alloc = 1'b1;
            dec.sec_excl = op_i.excl;
            dec.mon_defer_set = read && op_i.excl;
            dec.mon_defer_clear = atomic;
            dec.alloc.line = op_i.line;
            dec.alloc.no_alloc = 1'b1;
            dec.alloc.part = op_i.part;
            dec.alloc.fwd = fwd;
            dec.alloc.fwd_idx = fwd_idx_i;
            dec.alloc.wait_wb = trk_hit && !fwd;
            dec.fwd_pin = fwd;
            dec.fwd_idx = fwd_idx_i;
            if (atomic) begin
              need_mem = 1'b1;
              dec.mem_alloc = 1'b1;
              dec.mem_line = op_i.line;
              dec.mem_part = op_i.part;
              dec.alloc.wr_reserved = 1'b1;
            end
          end
        end
        dec.miss_token = !hit_any;
      end
    end else if (maint_line || prep_i.scrub || prep_i.ecc_fix) begin
      // Maintenance, scrub and ECC correction
      if (maint_line && !op_i.by_way && order_replay) begin
        hazard = KN_RPL_ORDER;
      end else if (maint_line && !op_i.by_way && mshr_hit) begin
        hazard = KN_RPL_SET_PENDING;
      end else if (maint_line && !op_i.by_way && (wb_hit || trk_hit)) begin
        hazard = KN_RPL_LINE_TRACKED;
      end else if (op_i.by_way && pending[act_way]) begin
        if (maint_line) begin
          hazard = KN_RPL_SET_PENDING;
        end
      end else if ((op_i.by_way || hit_any) && act_entry.valid && !act_lost
                   && !(maint_line && op_i.by_way && !maint_in_scope)) begin
        if (!maint_line) begin
          dec.data_valid = 1'b1;
          dec.dop = prep_i.scrub ? KN_DOP_SCRUB : KN_DOP_ECC_FIX;
        end else begin
          if (maint_clean && act_entry.dirty) begin
            need_mem = 1'b1;
            dec.mem_alloc = 1'b1;
            dec.mem_line = {act_entry.tag[TAG_W-1:0], set};
            dec.mem_part = act_entry.part;
            dec.data_valid = 1'b1;
            dec.dop = KN_DOP_CLEAN;
            dec.victim = 1'b1;
            new_entry[act_way].dirty = 1'b0;
            change_we[act_way] = 1'b1;
          end
          if (maint_inval) begin
            new_entry[act_way] = '0;
            change_we[act_way] = 1'b1;
            dec.occ_dec0 = 1'b1;
            dec.occ_dec0_part = act_entry.part;
            dec.stash_dec0 = act_entry.stash;
            dec.stash_dec0_part = act_entry.part;
          end
        end
      end
    end else if (fill_inval) begin
      // Fill error: the pending way goes invalid, never replayed
      new_entry[op_i.way] = '0;
      change_we[op_i.way] = 1'b1;
      dec.occ_dec0 = entry[op_i.way].valid;
      dec.occ_dec0_part = entry[op_i.way].part;
      dec.stash_dec0 = entry[op_i.way].valid && entry[op_i.way].stash;
      dec.stash_dec0_part = entry[op_i.way].part;
      dec.inval_done = 1'b1;
      dec.way = op_i.way;
    end

    // Resources
    if (hazard == KN_RPL_NONE) begin
      if (need_mshr && !mshr_avail) begin
        hazard = KN_RPL_MSHR_FULL;
      end else if (need_mem && !wb_avail) begin
        hazard = KN_RPL_WB_FULL;
      end else if (need_mem && !trk_avail) begin
        hazard = KN_RPL_MTRK_FULL;
      end else if ((need_rsp && !rsp_avail) || (need_ack && !ack_avail)) begin
        hazard = KN_RPL_RSP_FULL;
      end else if (mon_busy_i && (dec.mon_set || dec.mon_clear || (write && op_i.excl))) begin
        hazard = KN_RPL_MON_BUSY;
      end
    end

    dec.replay = valid_i && (hazard != KN_RPL_NONE);
    dec.commit = valid_i && (hazard == KN_RPL_NONE);
    dec.cause = hazard;
    dec.maint_commit = dec.commit && (maint_line || prep_i.scrub);
    dec.maint_replay = dec.replay && (maint_line || prep_i.scrub);

    // A replayed operation leaves only its ECC fixes behind
    if (!dec.commit) begin
      dec.commit = 1'b0;
      dec.rrip_we = 1'b0;
      dec.mshr_alloc = 1'b0;
      dec.mshr_append = 1'b0;
      dec.mem_alloc = 1'b0;
      dec.fwd_pin = 1'b0;
      dec.rsp_reserve = 1'b0;
      dec.ack_reserve = 1'b0;
      dec.ack_now = 1'b0;
      dec.wdb_free = 1'b0;
      dec.miss_token = 1'b0;
      dec.mon_set = 1'b0;
      dec.mon_clear = 1'b0;
      dec.mon_defer_set = 1'b0;
      dec.mon_defer_clear = 1'b0;
      dec.occ_inc = 1'b0;
      dec.occ_dec0 = 1'b0;
      dec.stash_inc = 1'b0;
      dec.stash_dec0 = 1'b0;
      dec.count_hit = 1'b0;
      dec.count_miss = 1'b0;
      dec.data_valid = 1'b0;
      dec.inval_done = 1'b0;
      dec.maint_commit = 1'b0;
      new_entry = entry;
      change_we = '0;
    end
    dec.miss_token = dec.miss_token && dec.count_miss;

    // Uncorrectable ways outside pending lines are invalidated, pending ones
    // repaired, and corrected ways written back, whatever the outcome
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      if (ue_lost[way] && !err_hold) begin
        new_entry[way] = '0;
      end
    end
    // The lost way leaves the counters by its separately coded copy, since
    // its own codeword cannot be trusted
    dec.occ_dec1 = valid_i && !err_hold && ue_error && lost_copy_i.valid;
    dec.occ_dec1_part = lost_copy_i.part;
    dec.stash_dec1 = valid_i && !err_hold && ue_error && lost_copy_i.valid && lost_copy_i.stash;
    dec.stash_dec1_part = lost_copy_i.part;
    dec.err_ce = (valid_i && !err_hold && !fill_inval) ? ce : '0;
    dec.err_ue = (valid_i && !err_hold && !fill_inval) ? ue : '0;

    // Ways written: changes of a committed operation and ECC fixes
    dec.tag_we = valid_i ? ((change_we | fix_we) & ~way_off_i) : '0;
  end

  assign fix_we  = err_hold ? '0 : (ce | ue);
  assign dec_o   = dec;
  assign entry_o = new_entry;

endmodule
