// Bound checker of kn_mem_trk.
//
// The AW queue takes the line of a slot from the RAM copy a cycle after the
// push, and the freed line comes from the other copy, so we check both
// against the flop table that the lookups compare.
module kn_mem_trk_chk
  import kn_pkg::*;
#(
    parameter  int unsigned TRK_DEPTH = KN_MTRK_DEPTH,
    localparam int unsigned TrkW      = (TRK_DEPTH > 1) ? $clog2(TRK_DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   issue_go_o,
    input logic                   fwd_go_o,
    input logic                   awvalid_o,
    input logic [KN_MEM_ID_W-1:0] awid_o,
    input logic [  KN_LINE_W-1:0] awline_o,
    input logic                   bvalid_i,
    input logic                   bready_o,
    input logic [KN_MEM_ID_W-1:0] bid_i,
    input logic                   trk_freed_o,
    input logic [  KN_LINE_W-1:0] trk_freed_line_o,
    input logic                   w_valid_i,
    input logic                   wready_i,

    input logic [TRK_DEPTH-1:0] trk_valid_q,
    input logic [TRK_DEPTH-1:0] trk_issued_q,
    input logic [KN_LINE_W-1:0] trk_line_q    [TRK_DEPTH],
    input logic [          1:0] aw_count_q,
    input logic                 aw_write_q,
    input logic                 aw_late_q,
    input logic                 aw_late_slot_q
);

  `include "kn_chk_prologue.svh"

  default disable iff (check_off);

  logic [TrkW-1:0] aw_trk;
  logic [TrkW-1:0] b_trk;

  assign aw_trk = awid_o[TrkW-1:0];
  assign b_trk  = bid_i[TrkW-1:0];

  // AW queue
  a_aw_no_push_when_full :
  assert property (!(issue_go_o && aw_count_q == 2'd2))
  else $error("write issued into a full AW queue");

  a_aw_count_in_range :
  assert property (aw_count_q <= 2'd2)
  else $error("AW queue count above its depth");

  a_aw_late_slot :
  assert property (aw_late_q |-> aw_count_q != '0 && aw_late_slot_q != aw_write_q)
  else $error("late line write to a slot that is not the newest");

  a_aw_tracked_line :
  assert property (awvalid_o |->
      trk_valid_q[aw_trk] && trk_issued_q[aw_trk] && awline_o == trk_line_q[aw_trk])
  else $error("AW %0d shows line %h, not its tracked line", aw_trk, awline_o);

  // Read port of the data RAM
  a_one_read :
  assert property (!(issue_go_o && fwd_go_o))
  else $error("W issue and forward copy granted the read port together");

  a_issue_slot_free :
  assert property (issue_go_o |-> !w_valid_i || wready_i)
  else $error("write issued while a W beat is held");

  // Freed line from the B copy
  a_freed_line :
  assert property (bvalid_i && bready_o |=> trk_freed_o && trk_freed_line_o == trk_line_q[$past(
      b_trk
  )])
  else $error("freed line %h is not the line of the write that got its B", trk_freed_line_o);

endmodule
