// Bank issue of the data array. Every cycle it picks at most one operation
// for the shared access stage, from the head of a bank queue, from the T5
// operation when its bank queue is empty, or from the local ECC-correction
// slot, and it picks the oldest fill that can write its bank, which waits a
// cycle if the issued operation reads that bank. Both only load the
// bank command registers, so nothing decided here reaches a RAM pin in the
// same cycle. A row whose read-modify-write is between its read and its
// write is never accessed, and a starved fill takes its bank ahead of the
// bank queue.
module kn_data_issue
  import kn_pkg::*;
  import kn_data_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned FILL_SLOTS = KN_FILL_QUEUE_DEPTH,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned SlotW = $clog2(FILL_SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // T5 operation and bank queue heads
    input  logic                       t5_valid_i,
    input  kn_data_op_t                t5_op_i,
    input  logic        [KN_BANKS-1:0] head_valid_i,
    input  kn_data_op_t [KN_BANKS-1:0] head_op_i,
    output logic        [KN_BANKS-1:0] push_o,
    output logic        [KN_BANKS-1:0] pop_o,

    // Rows locked by the read-modify-writes in the access, row, read, modify
    // and write stages
    input logic [KN_RMW_STAGES-1:0]                   lock_valid_i,
    input logic [KN_RMW_STAGES-1:0][KN_SET_W_MAX-1:0] lock_set_i,
    input logic [KN_RMW_STAGES-1:0][    KN_WAY_W-1:0] lock_way_i,

    // Bank and port state
    input logic [KN_BANKS-1:0] busy_now_i,
    input logic [KN_BANKS-1:0] busy_next_i,
    input logic                merge_wdb_want_i,
    input logic                err_room_i,
    input logic                fix_room_i,

    // Local ECC-correction slot
    input  logic                    fix_valid_i,
    input  logic [KN_SET_W_MAX-1:0] fix_set_i,
    input  logic [    KN_WAY_W-1:0] fix_way_i,
    output logic                    fix_take_o,

    // Issued operation
    output logic                        issue_o,
    output logic        [KN_BANK_W-1:0] issue_bank_o,
    output kn_data_rd_t                 issue_rec_o,

    output logic                issue_wdb_o,
    output logic [KN_WDB_W-1:0] issue_wdb_idx_o,
    output logic                issue_full_o,

    // Fill queue
    input  logic [FILL_SLOTS-1:0]                 slot_bank_i,
    input  logic [FILL_SLOTS-1:0]                 slot_wb_i,
    input  logic [FILL_SLOTS-1:0]                 slot_starved_i,
    input  logic [FILL_SLOTS-1:0][     SET_W-1:0] slot_set_i,
    input  logic [FILL_SLOTS-1:0][  KN_WAY_W-1:0] slot_way_i,
    input  logic [     SlotW-1:0]                 slot_head_i,
    input  logic [  KN_BANKS-1:0][FILL_SLOTS-1:0] fill_conflict_i,
    output logic [FILL_SLOTS-1:0]                 slot_row_ok_o,
    output logic                                  fill_pick_o,
    output logic                                  fill_write_o,
    output logic [     SlotW-1:0]                 fill_write_idx_o,
    output logic [     SET_W-1:0]                 fill_write_set_o,
    output logic [  KN_WAY_W-1:0]                 fill_write_way_o,
    output logic [  KN_BANKS-1:0]                 bank_read_o
);

  localparam int unsigned Banks = KN_BANKS;

  // Row of an operation; set fields are KN_SET_W_MAX wide, and only the
  // slice's own set bits name a row
  function automatic logic row_locked(input logic [KN_RMW_STAGES-1:0] lock_valid,
                                      input logic [KN_RMW_STAGES-1:0][KN_SET_W_MAX-1:0] lock_set,
                                      input logic [KN_RMW_STAGES-1:0][KN_WAY_W-1:0] lock_way,
                                      input logic [SET_W-1:0] set, input logic [KN_WAY_W-1:0] way);
    logic locked;
    locked = 1'b0;
    for (int unsigned s = 0; s < KN_RMW_STAGES; s++) begin
      if (lock_valid[s] && (lock_set[s][SET_W-1:0] == set) && (lock_way[s] == way)) begin
        locked = 1'b1;
      end
    end
    return locked;
  endfunction

  // ---------------------------------------------------------------------------
  // What an operation needs from its bank and the shared ports

  typedef struct packed {
    logic    victim_phase;
    kn_dop_e dop;
    logic    uses_read;
    logic    uses_wdb;
    logic    uses_wb;
    logic    late_write;
    logic    logs_err;
    logic    asks_fix;
  } need_t;

  // A hit that evicts a victim first reads the victim, then runs as itself.
  // A clean carries the victim flag for the line of its records, but its own
  // read already takes the line to the write-back buffer, so it has no victim
  // phase.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic need_t op_needs(input kn_data_op_t op, input logic victim_done);
    need_t need;
    need = '0;
    need.victim_phase = op.victim && !victim_done && !(op.dop inside {KN_DOP_VICTIM, KN_DOP_CLEAN});
    need.dop = need.victim_phase ? KN_DOP_VICTIM : op.dop;
    unique case (need.dop)
      KN_DOP_READ: begin
        need.uses_read = !op.fix_tag;
        need.asks_fix  = !op.fix_tag;
      end
      KN_DOP_SCRUB: begin
        need.uses_read = 1'b1;
        need.asks_fix  = 1'b1;
      end
      KN_DOP_ECC_FIX: need.uses_read = 1'b1;
      KN_DOP_CLEAN: begin
        need.uses_read = 1'b1;
        need.uses_wb   = 1'b1;
        need.asks_fix  = 1'b1;
      end
      KN_DOP_VICTIM: begin
        need.uses_read = 1'b1;
        need.uses_wb   = 1'b1;
      end
      KN_DOP_RMW: begin
        need.uses_read = 1'b1;
        need.uses_wdb  = 1'b1;
      end
      KN_DOP_WRITE_FULL: begin
        need.uses_wdb   = 1'b1;
        need.late_write = 1'b1;
      end
      KN_DOP_WRITE_AROUND: begin
        need.uses_wdb = 1'b1;
        need.uses_wb  = 1'b1;
      end
      default: ;
    endcase
    need.logs_err = need.uses_read && (need.dop != KN_DOP_ECC_FIX);
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Candidates: the queue head, or the T5 operation of an empty queue. The
  // heads are judged on registered state alone and the T5 operation apart
  // from them, so that the WDB port and the choice among the heads never wait
  // for the T5 input.

  logic [KN_BANK_W-1:0] t5_bank;
  logic [Banks-1:0] t5_here;
  logic [Banks-1:0] victim_done_q;
  need_t [Banks-1:0] head_need;
  need_t [Banks-1:0] t5_need;
  logic [Banks-1:0] head_ok;
  logic [Banks-1:0] t5_ok;
  logic [Banks-1:0] fill_prio;
  logic fill_wb_hold;

  assign t5_bank = t5_op_i.set[KN_BANK_W-1:0];
  assign fill_wb_hold = |slot_wb_i;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      t5_here[b]   = t5_valid_i && (t5_op_i.dop != KN_DOP_NONE) && (t5_bank == KN_BANK_W'(b));
      head_need[b] = op_needs(head_op_i[b], victim_done_q[b]);
      t5_need[b]   = op_needs(t5_op_i, victim_done_q[b]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bank_ok(input need_t need, input logic locked, input logic prio,
                                   input logic busy_now, input logic busy_next,
                                   input logic merge_wdb_want, input logic wb_hold,
                                   input logic err_room, input logic fix_room);
    return !locked && !((need.uses_read || need.late_write) && prio)
        && !(need.uses_read && busy_now) && !(need.late_write && busy_next)
        && !(need.uses_wdb && merge_wdb_want) && !(need.uses_wb && wb_hold)
        && !(need.logs_err && !err_room) && !(need.asks_fix && !fix_room);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic head_locked;
      logic t5_locked;
      head_locked = (head_need[b].uses_read || head_need[b].late_write) && row_locked(
          lock_valid_i, lock_set_i, lock_way_i, head_op_i[b].set[SET_W-1:0], head_op_i[b].way);
      t5_locked = (t5_need[b].uses_read || t5_need[b].late_write) &&
          row_locked(lock_valid_i, lock_set_i, lock_way_i, t5_op_i.set[SET_W-1:0], t5_op_i.way);
      head_ok[b] = head_valid_i[b] && bank_ok(
        head_need[b],
        head_locked,
        fill_prio[b],
        busy_now_i[b],
        busy_next_i[b],
        merge_wdb_want_i,
        fill_wb_hold,
        err_room_i,
        fix_room_i
      );
      t5_ok[b] = t5_here[b] && bank_ok(
        t5_need[b],
        t5_locked,
        fill_prio[b],
        busy_now_i[b],
        busy_next_i[b],
        merge_wdb_want_i,
        fill_wb_hold,
        err_room_i,
        fix_room_i
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Local correction first, then the queue heads in turn, then the T5
  // operation. The T5 operation only takes a cycle that no queue head can use
  // and never one that reads the WDB.

  logic [KN_BANK_W-1:0] fix_bank;
  logic [Banks-1:0] queue_req;
  logic [Banks-1:0] queue_gnt;
  logic [Banks-1:0] t5_req;
  logic [Banks-1:0] t5_wdb;
  logic [Banks-1:0] issue_gnt;
  logic queue_issue;
  logic [KN_BANK_W-1:0] queue_bank;
  logic [KN_BANK_W-1:0] gnt_bank;
  // The port needs of the issued operation were judged above
  /* verilator lint_off UNUSEDSIGNAL */
  need_t gnt_need;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fix_bank = fix_set_i[KN_BANK_W-1:0];
  assign fix_take_o = fix_valid_i && !busy_now_i[fix_bank] && !fill_prio[fix_bank] && !row_locked(
      lock_valid_i, lock_set_i, lock_way_i, fix_set_i[SET_W-1:0], fix_way_i
  );
  assign queue_req = fix_take_o ? '0 : head_ok;
  assign queue_issue = queue_req != '0;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      t5_wdb[b] = t5_need[b].uses_wdb;
    end
  end

  assign t5_req = (fix_take_o || queue_issue) ? '0 : (t5_ok & ~head_valid_i & ~t5_wdb);

  kn_rr_arb #(
      .N(Banks)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (queue_req),
      .gnt_o   (queue_gnt),
      .accept_i(queue_issue)
  );

  // At most one bank holds the T5 operation
  assign issue_gnt = queue_gnt | t5_req;

  always_comb begin
    queue_bank = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (queue_gnt[b]) begin
        queue_bank = KN_BANK_W'(b);
      end
    end
  end

  assign gnt_bank = queue_issue ? queue_bank : t5_bank;
  assign gnt_need = queue_issue ? head_need[queue_bank] : t5_need[t5_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (queue_gnt[b]) begin
          victim_done_q[b] <= head_need[b].victim_phase;
        end else if (t5_req[b]) begin
          victim_done_q[b] <= t5_need[b].victim_phase;
        end
      end
    end
  end

  // A T5 operation that is not issued whole enters its queue
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      pop_o[b]  = queue_gnt[b] && !head_need[b].victim_phase;
      push_o[b] = t5_here[b] && !(t5_req[b] && !t5_need[b].victim_phase);
    end
  end

  // Issued record
  always_comb begin
    issue_o = fix_take_o || (issue_gnt != '0);
    issue_bank_o = fix_take_o ? fix_bank : gnt_bank;
    issue_rec_o = '0;
    if (fix_take_o) begin
      issue_rec_o.op.dop = KN_DOP_ECC_FIX;
      issue_rec_o.op.set = fix_set_i;
      issue_rec_o.op.way = fix_way_i;
      issue_rec_o.dop = KN_DOP_ECC_FIX;
      issue_rec_o.rmw = 1'b1;
      issue_full_o = 1'b0;
    end else begin
      issue_rec_o.op = queue_issue ? head_op_i[queue_bank] : t5_op_i;
      issue_rec_o.dop = gnt_need.dop;
      issue_rec_o.rmw = !gnt_need.victim_phase
          && ((gnt_need.dop == KN_DOP_RMW) || (gnt_need.dop == KN_DOP_ECC_FIX));
      issue_rec_o.log_err = gnt_need.logs_err;
      issue_rec_o.ask_fix = gnt_need.asks_fix;
      issue_full_o = gnt_need.late_write;
    end
    issue_rec_o.bank = issue_bank_o;
  end

  // Only a queue head reads the WDB
  assign issue_wdb_o = queue_issue && head_need[queue_bank].uses_wdb;
  assign issue_wdb_idx_o = head_op_i[queue_bank].wdb_idx;

  always_comb begin
    bank_read_o = '0;
    if (fix_take_o || ((issue_gnt != '0) && gnt_need.uses_read)) begin
      bank_read_o[issue_bank_o] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill writes: the oldest fill whose bank is free and whose row has no older
  // access pending. A starved fill takes its bank ahead of the bank's queue.

  logic [FILL_SLOTS-1:0] slot_starved_ok;
  logic [FILL_SLOTS-1:0][KN_BANK_W-1:0] slot_bank_idx;
  logic starved_any;
  logic [SlotW-1:0] starved_idx;
  logic free_any;
  logic [SlotW-1:0] free_idx;

  always_comb begin
    for (int unsigned i = 0; i < FILL_SLOTS; i++) begin
      slot_bank_idx[i] = slot_set_i[i][KN_BANK_W-1:0];
      slot_row_ok_o[i] = !fill_conflict_i[slot_bank_idx[i]][i] &&
          !row_locked(lock_valid_i, lock_set_i, lock_way_i, slot_set_i[i], slot_way_i[i]);
      slot_starved_ok[i] = slot_bank_i[i] && slot_starved_i[i] && slot_row_ok_o[i];
    end
  end

  // The starved choice depends on registered state only, since it steers the
  // issue of the bank heads. Its bank issues nothing new, so the writes still
  // in flight to the bank drain within a few cycles and the fill goes.
  always_comb begin
    starved_any = 1'b0;
    starved_idx = '0;
    for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head_i + SlotW'(k);
      if (slot_starved_ok[i] && !starved_any) begin
        starved_any = 1'b1;
        starved_idx = i;
      end
    end
  end

  always_comb begin
    fill_prio = '0;
    if (starved_any) begin
      fill_prio[slot_bank_idx[starved_idx]] = 1'b1;
    end
  end

  // Oldest first, from the queue head. The choice and its line do not wait
  // for the operation issued in this cycle, which only decides whether the
  // chosen fill is written now.
  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head_i + SlotW'(k);
      if (slot_bank_i[i] && slot_row_ok_o[i] && !busy_now_i[slot_bank_idx[i]] && !free_any) begin
        free_any = 1'b1;
        free_idx = i;
      end
    end
  end

  assign fill_pick_o = starved_any || free_any;
  assign fill_write_idx_o = starved_any ? starved_idx : free_idx;
  assign fill_write_o = starved_any ? !busy_now_i[slot_bank_idx[starved_idx]]
      : (free_any && !bank_read_o[slot_bank_idx[free_idx]]);
  assign fill_write_set_o = slot_set_i[fill_write_idx_o];
  assign fill_write_way_o = slot_way_i[fill_write_idx_o];

endmodule
