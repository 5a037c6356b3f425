// Bank issue of the data array. Every cycle it picks at most one operation
// for the shared access stage, from the head of a bank queue, from the T5
// operation when its bank queue is empty, or from the local ECC-correction
// slot, and it picks the fill that writes a free bank. Both only load the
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

    // Rows locked by the read-modify-writes in the access, read, modify and
    // write stages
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

    output logic issue_wdb_o,
    output logic issue_full_o,

    // Fill queue
    input  logic [FILL_SLOTS-1:0]                 slot_bank_i,
    input  logic [FILL_SLOTS-1:0]                 slot_wb_i,
    input  logic [FILL_SLOTS-1:0]                 slot_starved_i,
    input  logic [FILL_SLOTS-1:0][     SET_W-1:0] slot_set_i,
    input  logic [FILL_SLOTS-1:0][  KN_WAY_W-1:0] slot_way_i,
    input  logic [     SlotW-1:0]                 slot_head_i,
    input  logic [  KN_BANKS-1:0][FILL_SLOTS-1:0] fill_conflict_i,
    output logic [FILL_SLOTS-1:0]                 slot_row_ok_o,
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
  // Candidates: the queue head, or the T5 operation of an empty queue

  logic [KN_BANK_W-1:0] t5_bank;
  logic [Banks-1:0] t5_here;
  logic [Banks-1:0] cand_valid;
  kn_data_op_t [Banks-1:0] cand_op;

  assign t5_bank = t5_op_i.set[KN_BANK_W-1:0];

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      t5_here[b] = t5_valid_i && (t5_op_i.dop != KN_DOP_NONE) && (t5_bank == KN_BANK_W'(b));
      cand_valid[b] = head_valid_i[b] || t5_here[b];
      cand_op[b] = head_valid_i[b] ? head_op_i[b] : t5_op_i;
    end
  end

  // ---------------------------------------------------------------------------
  // What each candidate needs

  logic [Banks-1:0] victim_done_q;
  logic [Banks-1:0] victim_phase;
  kn_dop_e [Banks-1:0] cand_dop;
  logic [Banks-1:0] uses_read;
  logic [Banks-1:0] uses_wdb;
  logic [Banks-1:0] uses_wb;
  logic [Banks-1:0] late_write;
  logic [Banks-1:0] logs_err;
  logic [Banks-1:0] asks_fix;
  logic [Banks-1:0] locked;
  logic [Banks-1:0] fill_prio;
  logic [Banks-1:0] eligible;
  logic fill_wb_hold;

  assign fill_wb_hold = |slot_wb_i;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      victim_phase[b] = cand_op[b].victim && !victim_done_q[b] && (cand_op[b].dop != KN_DOP_VICTIM);
      cand_dop[b] = victim_phase[b] ? KN_DOP_VICTIM : cand_op[b].dop;
      uses_read[b] = 1'b0;
      uses_wdb[b] = 1'b0;
      uses_wb[b] = 1'b0;
      late_write[b] = 1'b0;
      asks_fix[b] = 1'b0;
      unique case (cand_dop[b])
        KN_DOP_READ: begin
          uses_read[b] = !cand_op[b].fix_tag;
          asks_fix[b]  = !cand_op[b].fix_tag;
        end
        KN_DOP_SCRUB: begin
          uses_read[b] = 1'b1;
          asks_fix[b]  = 1'b1;
        end
        KN_DOP_ECC_FIX: uses_read[b] = 1'b1;
        KN_DOP_CLEAN: begin
          uses_read[b] = 1'b1;
          uses_wb[b]   = 1'b1;
          asks_fix[b]  = 1'b1;
        end
        KN_DOP_VICTIM: begin
          uses_read[b] = 1'b1;
          uses_wb[b]   = 1'b1;
        end
        KN_DOP_RMW: begin
          uses_read[b] = 1'b1;
          uses_wdb[b]  = 1'b1;
        end
        KN_DOP_WRITE_FULL: begin
          uses_wdb[b]   = 1'b1;
          late_write[b] = 1'b1;
        end
        KN_DOP_WRITE_AROUND: begin
          uses_wdb[b] = 1'b1;
          uses_wb[b]  = 1'b1;
        end
        default: ;
      endcase
      logs_err[b] = uses_read[b] && (cand_dop[b] != KN_DOP_ECC_FIX);
      locked[b] = (uses_read[b] || late_write[b]) && row_locked(
          lock_valid_i, lock_set_i, lock_way_i, cand_op[b].set[SET_W-1:0], cand_op[b].way);
      eligible[b] = cand_valid[b] && !locked[b]
          && !((uses_read[b] || late_write[b]) && fill_prio[b])
          && !(uses_read[b] && busy_now_i[b])
          && !(late_write[b] && busy_next_i[b])
          && !(uses_wdb[b] && merge_wdb_want_i)
          && !(uses_wb[b] && fill_wb_hold)
          && !(logs_err[b] && !err_room_i)
          && !(asks_fix[b] && !fix_room_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Local correction first, then the queue heads in turn, then the T5
  // operation. The T5 operation only takes a cycle that no queue head can use
  // and never one that reads the WDB, so neither the WDB port nor the choice
  // among the queue heads waits for the T5 input.

  logic [KN_BANK_W-1:0] fix_bank;
  logic [Banks-1:0] queue_req;
  logic [Banks-1:0] queue_gnt;
  logic [Banks-1:0] t5_req;
  logic [Banks-1:0] issue_gnt;

  assign fix_bank = fix_set_i[KN_BANK_W-1:0];
  assign fix_take_o = fix_valid_i && !busy_now_i[fix_bank] && !fill_prio[fix_bank] && !row_locked(
      lock_valid_i, lock_set_i, lock_way_i, fix_set_i[SET_W-1:0], fix_way_i
  );
  assign queue_req = fix_take_o ? '0 : (eligible & head_valid_i);
  assign t5_req = (fix_take_o || (queue_req != '0)) ? '0 : (eligible & ~head_valid_i & ~uses_wdb);

  kn_rr_arb #(
      .N(Banks)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (queue_req),
      .gnt_o   (queue_gnt),
      .accept_i(|queue_req)
  );

  // At most one bank holds the T5 operation
  assign issue_gnt = queue_gnt | t5_req;

  logic [KN_BANK_W-1:0] gnt_bank;

  always_comb begin
    gnt_bank = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (issue_gnt[b]) begin
        gnt_bank = KN_BANK_W'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (issue_gnt[b]) begin
          victim_done_q[b] <= victim_phase[b];
        end
      end
    end
  end

  // A T5 operation that is not issued whole enters its queue
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      pop_o[b]  = issue_gnt[b] && !victim_phase[b] && head_valid_i[b];
      push_o[b] = t5_here[b] && !(issue_gnt[b] && !victim_phase[b] && !head_valid_i[b]);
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
      issue_wdb_o = 1'b0;
      issue_full_o = 1'b0;
    end else begin
      issue_rec_o.op = cand_op[gnt_bank];
      issue_rec_o.dop = cand_dop[gnt_bank];
      issue_rec_o.rmw = !victim_phase[gnt_bank]
          && ((cand_dop[gnt_bank] == KN_DOP_RMW) || (cand_dop[gnt_bank] == KN_DOP_ECC_FIX));
      issue_rec_o.log_err = logs_err[gnt_bank];
      issue_rec_o.ask_fix = asks_fix[gnt_bank];
      issue_wdb_o = uses_wdb[gnt_bank];
      issue_full_o = late_write[gnt_bank];
    end
    issue_rec_o.bank = issue_bank_o;
  end

  always_comb begin
    bank_read_o = '0;
    if (fix_take_o || ((issue_gnt != '0) && uses_read[gnt_bank])) begin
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

  // Oldest first, from the queue head
  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
      logic [SlotW-1:0] i;
      i = slot_head_i + SlotW'(k);
      if (slot_bank_i[i] && slot_row_ok_o[i] && !busy_now_i[slot_bank_idx[i]]
          && !bank_read_o[slot_bank_idx[i]] && !free_any) begin
        free_any = 1'b1;
        free_idx = i;
      end
    end
  end

  assign fill_write_o = starved_any ? !busy_now_i[slot_bank_idx[starved_idx]] : free_any;
  assign fill_write_idx_o = starved_any ? starved_idx : free_idx;
  assign fill_write_set_o = slot_set_i[fill_write_idx_o];
  assign fill_write_way_o = slot_way_i[fill_write_idx_o];

endmodule
