// Bound checker of kn_rob.
//
// Every burst gets a sequence number of its ID when it is created, and the
// bursts of an ID must start in that order. Slots are answered once per use.
module kn_rob_chk #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned ID_W  = 8,
    localparam int unsigned SlotW = $clog2(DEPTH),
    localparam int unsigned SeqW  = SlotW + 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       create,
    input logic [          SlotW-1:0] alloc_slot,
    input logic [          SlotW-1:0] burst_slot,
    input logic                       fin_valid,
    input logic [          SlotW-1:0] fin_slot,
    input logic                       alloc_valid,
    input logic [           ID_W-1:0] alloc_id,
    input logic                       start,
    input logic                       start_ram,
    input logic [          SlotW-1:0] start_slot,
    input logic [          DEPTH-1:0] eligible,
    input logic                       pick_take,
    input logic [          DEPTH-1:0] start_gnt,
    input logic [          DEPTH-1:0] ram_candidate_mask,
    input logic                       pick_valid_q,
    input logic [          SlotW-1:0] pick_slot_q,
    input logic                       bypass_ok,
    input logic                       start_bypass,
    input logic                       cur_valid_q,
    input logic                       buf_rob_valid_i,
    input logic [          SlotW-1:0] buf_rob_slot_i,
    input logic [          DEPTH-1:0] free_q,
    input logic [          DEPTH-1:0] present_q,
    input logic [          DEPTH-1:0] head,
    input logic [          DEPTH-1:0] fin_free,
    input logic [$clog2(DEPTH+1)-1:0] rsv_count_q,
    input logic                       rob_r_valid_o,
    input logic                       rob_r_ready_i,
    input logic [           ID_W-1:0] rob_r_id_o,
    input logic [                1:0] rob_r_resp_o,
    input logic                       rob_r_last_o
);

  localparam int unsigned NumIds = 1 << ID_W;

  `include "kn_chk_prologue.svh"

  // Sequence numbers per ID
  logic [NumIds-1:0][SeqW-1:0] created_q;
  logic [NumIds-1:0][SeqW-1:0] started_q;
  logic [DEPTH-1:0][SeqW-1:0] burst_seq_q;
  logic [DEPTH-1:0][ID_W-1:0] burst_id_q;
  logic [ID_W-1:0] start_id;
  logic [DEPTH-1:0][SlotW-1:0] owner_q;
  logic [DEPTH-1:0] left_behind;
  logic [ID_W-1:0] r_expect_id_q;
  logic [$clog2(DEPTH+1)-1:0] free_count;

  assign start_id = burst_id_q[start_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      created_q <= '0;
      started_q <= '0;
    end else begin
      if (create) begin
        created_q[alloc_id] <= created_q[alloc_id] + 1'b1;
      end
      if (start) begin
        started_q[start_id] <= started_q[start_id] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (create) begin
      burst_seq_q[alloc_slot] <= created_q[alloc_id];
      burst_id_q[alloc_slot]  <= alloc_id;
    end
    if (start) r_expect_id_q <= start_id;
    if (alloc_valid) owner_q[alloc_slot] <= burst_slot;
  end

  // Slots of the finishing burst that stay in use after this cycle
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      left_behind[slot] = !free_q[slot] && !fin_free[slot] && (owner_q[slot] == fin_slot);
    end
  end

  always_comb begin
    free_count = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      free_count += $clog2(DEPTH + 1)'(free_q[slot]);
    end
  end

  // Per-ID order
  a_id_order :
  assert property (@(posedge clk_i) disable iff (check_off)
      start |-> burst_seq_q[start_slot] == started_q[start_id])
  else $error("ROB burst of ID %0h started out of order", start_id);

  a_start_once :
  assert property (@(posedge clk_i) disable iff (check_off) start |-> head[start_slot])
  else $error("ROB burst started twice or ahead of an older burst of its ID");

  a_start_eligible :
  assert property (@(posedge clk_i) disable iff (check_off) start_ram |-> eligible[start_slot])
  else $error("ROB burst in slot %0d started from the RAM without being eligible", start_slot);

  // Start candidates
  a_pick_eligible :
  assert property (@(posedge clk_i) disable iff (check_off) pick_valid_q |-> eligible[pick_slot_q])
  else $error("ROB pick of slot %0d is not eligible", pick_slot_q);

  a_pick_not_starting :
  assert property (@(posedge clk_i) disable iff (check_off)
      pick_take |-> (start_gnt & ram_candidate_mask) == '0)
  else $error("ROB picked the slot that may start in the same cycle");

  a_bypass_eligible :
  assert property (@(posedge clk_i) disable iff (check_off) start_bypass |-> bypass_ok)
  else $error("ROB bypass of a line whose burst may not start");

  a_no_interleave :
  assert property (@(posedge clk_i) disable iff (check_off) start |-> !cur_valid_q)
  else $error("ROB burst started inside another");

  // Slots
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (check_off) alloc_valid |-> free_q[alloc_slot])
  else $error("ROB slot allocated while in use");

  a_answer_once :
  assert property (@(posedge clk_i) disable iff (check_off)
      buf_rob_valid_i |-> !free_q[buf_rob_slot_i] && !present_q[buf_rob_slot_i])
  else $error("ROB slot %0d answered while free or already answered", buf_rob_slot_i);

  a_free_once :
  assert property (@(posedge clk_i) disable iff (check_off) (fin_free & free_q) == '0)
  else $error("ROB slot freed twice");

  a_fin_frees_all :
  assert property (@(posedge clk_i) disable iff (check_off) fin_valid |-> left_behind == '0)
  else $error("ROB burst in slot %0d finished with slots still held", fin_slot);

  a_reserve_covered :
  assert property (@(posedge clk_i) disable iff (check_off) rsv_count_q <= free_count)
  else $error("ROB reservations exceed the free slots");

  // R channel
  a_r_id :
  assert property (@(posedge clk_i) disable iff (check_off)
      rob_r_valid_o |-> rob_r_id_o == r_expect_id_q)
  else $error("R beat carries ID %0h, its burst has ID %0h", rob_r_id_o, r_expect_id_q);

  a_r_held :
  assert property (@(posedge clk_i) disable iff (check_off)
      rob_r_valid_o && !rob_r_ready_i |=> rob_r_valid_o && $stable(
      {rob_r_id_o, rob_r_resp_o, rob_r_last_o}
  ))
  else $error("R beat changed before it was taken");

endmodule
