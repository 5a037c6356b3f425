// Bound checker of kn_ingress.
module kn_ingress_chk
  import kn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = KN_NUM_PORTS,
    // Offer to pick of a fill-error invalidation, in cycles of waiting
    parameter int unsigned INVAL_WAIT_MAX = 2,
    parameter int unsigned BALANCE_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        init_done_i,
    input logic                        admit_i,
    input logic                        bubble_i,
    input logic                        inval_valid_i,
    input logic                        valid_o,
    input logic                        pick_replay_i,
    input logic                        pick_inval_i,
    input logic                        pick_internal_i,
    input logic                        pick_port_i,
    input logic        [NUM_PORTS-1:0] rd_pop_i,
    input logic        [NUM_PORTS-1:0] wr_pop_i,
    input logic        [NUM_PORTS-1:0] rd_credit_i,
    input logic        [NUM_PORTS-1:0] wr_credit_i,
    input logic        [NUM_PORTS-1:0] wdata_credit_i,
    input logic        [ KN_PARTS-1:0] part_blocked_i,
    input kn_req_hdr_t                 port_hdr_i,
    input logic        [          4:0] share_used_i,
    input logic        [          4:0] maint_share_i,
    input logic                        port_req_i,

    input logic                                part_wr_i,
    input logic                                part_wr_reg_i,
    input logic [KN_PART_W-1:0]                part_wr_idx_i,
    input logic                                refill_i,
    input logic [KN_PART_W-1:0]                refill_part_i,
    input logic [ KN_PARTS-1:0]                reg_en_i,
    input logic [ KN_PARTS-1:0][BALANCE_W-1:0] balance_i,

    input logic                wdb_alloc_i,
    input logic [KN_WDB_W-1:0] wdb_alloc_idx_i,
    input logic                wdb_free_a_i,
    input logic [KN_WDB_W-1:0] wdb_free_a_idx_i,
    input logic                wdb_free_b_i,
    input logic [KN_WDB_W-1:0] wdb_free_b_idx_i
);

  `include "kn_chk_prologue.svh"

  default disable iff (check_off);

  // One source per pick
  a_one_source :
  assert property ($onehot0({pick_replay_i, pick_inval_i, pick_internal_i, pick_port_i}))
  else $error("two sources picked in one cycle");

  a_valid_matches_source :
  assert property (valid_o == (pick_replay_i || pick_inval_i || pick_internal_i || pick_port_i))
  else $error("pick valid does not match its source");

  a_bubble_empty :
  assert property (bubble_i |-> !valid_o || pick_inval_i)
  else $error("pick in a requested empty slot");

  // Fill-error invalidations wait at most INVAL_WAIT_MAX cycles, and only an
  // invalidation at that bound takes a requested empty slot
  int inval_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_wait_q <= 0;
    end else begin
      inval_wait_q <= (inval_valid_i && !pick_inval_i) ? inval_wait_q + 1 : 0;
    end
  end

  a_inval_wait_bounded :
  assert property (inval_wait_q <= INVAL_WAIT_MAX)
  else $error("fill-error invalidation waited %0d cycles", inval_wait_q);

  a_inval_bubble_overdue :
  assert property (bubble_i && pick_inval_i |-> inval_wait_q == INVAL_WAIT_MAX)
  else $error("invalidation took an empty slot before its bound");

  a_inval_picked_when_valid :
  assert property (pick_inval_i |-> inval_valid_i)
  else $error("invalidation picked while none is offered");

  a_one_pop :
  assert property ($onehot0({rd_pop_i, wr_pop_i}))
  else $error("more than one port FIFO popped");

  a_pops_are_port_picks :
  assert property (((rd_pop_i | wr_pop_i) != '0) == pick_port_i)
  else $error("port FIFO popped without a port pick");

  // Admission
  a_no_port_pick_before_init :
  assert property ((pick_port_i || pick_internal_i) |-> (init_done_i && admit_i))
  else $error("port or maintenance request picked without admission");

  a_regulated_partition_blocked :
  assert property (pick_port_i |-> !part_blocked_i[port_hdr_i.part])
  else $error("request of a blocked partition picked");

  // The share applies while a port request could take the slot
  a_maint_share :
  assert property (pick_internal_i && port_req_i |-> (share_used_i < 5'(maint_share_i)))
  else $error("maintenance above its share of slots");

  // A mask or quota write leaves the regulator alone. So an enable changes
  // only with a regulator write, and a balance rises only in its own refill
  // slot or with a regulator write of its partition.
  logic [KN_PARTS-1:0] reg_en_q;
  logic reg_write_q;

  always_ff @(posedge clk_i) begin
    reg_en_q <= reg_en_i;
    reg_write_q <= part_wr_i && part_wr_reg_i;
  end

  a_reg_en_on_regulator_write :
  assert property ((reg_en_i != reg_en_q) |-> reg_write_q)
  else $error("regulator enable changed without a PART_REGULATOR write");

  for (genvar p = 0; p < KN_PARTS; p++) begin : g_balance
    logic signed [BALANCE_W-1:0] balance;
    logic signed [BALANCE_W-1:0] balance_q;
    logic rise_allowed_q;

    assign balance = balance_i[p];

    always_ff @(posedge clk_i) begin
      balance_q <= balance;
      rise_allowed_q <= (refill_i && (refill_part_i == KN_PART_W'(p))) ||
          (part_wr_i && part_wr_reg_i && (part_wr_idx_i == KN_PART_W'(p)));
    end

    a_balance_rises_on_refill_or_write :
    assert property ((balance > balance_q) |-> rise_allowed_q)
    else $error("balance of partition %0d rose outside its refill and a PART_REGULATOR write", p);
  end

  // Credits follow pops by one cycle, so none leaves before init
  a_rd_credit_after_pop :
  assert property (rd_credit_i == $past(rd_pop_i))
  else $error("read credit without a pop");

  a_wr_credit_after_pop :
  assert property ((wr_credit_i == $past(wr_pop_i)) && (wdata_credit_i == $past(wr_pop_i)))
  else $error("write or data credit without a pop");

  a_no_credit_before_init :
  assert property (!$past(init_done_i) |-> ((rd_credit_i | wr_credit_i | wdata_credit_i) == '0))
  else $error("credit returned before init");

  // Write-data buffer: shadow of the lines in use
  logic [KN_WDB_DEPTH-1:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      if (wdb_alloc_i) used_q[wdb_alloc_idx_i] <= 1'b1;
      if (wdb_free_a_i) used_q[wdb_free_a_idx_i] <= 1'b0;
      if (wdb_free_b_i) used_q[wdb_free_b_idx_i] <= 1'b0;
    end
  end

  a_wdb_no_double_alloc :
  assert property (wdb_alloc_i |-> !used_q[wdb_alloc_idx_i])
  else $error("WDB line %0d allocated while in use", wdb_alloc_idx_i);

  a_wdb_free_a_in_use :
  assert property (wdb_free_a_i |-> used_q[wdb_free_a_idx_i])
  else $error("WDB line %0d freed by the tag pipe while free", wdb_free_a_idx_i);

  a_wdb_free_b_in_use :
  assert property (wdb_free_b_i |-> used_q[wdb_free_b_idx_i])
  else $error("WDB line %0d freed by the data unit while free", wdb_free_b_idx_i);

  a_wdb_no_same_free :
  assert property ((wdb_free_a_i && wdb_free_b_i) |-> (wdb_free_a_idx_i != wdb_free_b_idx_i))
  else $error("WDB line freed twice in one cycle");

endmodule
