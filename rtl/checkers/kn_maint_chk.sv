// Bound checker of the maintenance unit: operation accounting, completion,
// way power order and the walker's turns against the scrubber.
module kn_maint_chk
  import kn_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      csr_maint_start_i,
    input logic                      maint_csr_done_o,
    input logic                      maint_ingress_valid_o,
    input kn_pipe_op_t               maint_ingress_op_o,
    input logic                      ingress_maint_ready_i,
    input logic                      tagpipe_maint_commit_i,
    input logic                      tagpipe_maint_replay_i,
    input logic        [KN_WAYS-1:0] maint_tagpipe_alloc_ways_o,
    input logic        [KN_WAYS-1:0] maint_tagpipe_pwr_down_o,
    input logic        [KN_WAYS-1:0] maint_tagpipe_way_init_o,
    input logic        [KN_WAYS-1:0] maint_csr_way_power_o,
    input logic                      drain_done,
    input logic                      walk_complete,
    input logic                      walker_want
);

  `include "kn_chk_prologue.svh"

  // Our own count of issued and committed operations
  logic [31:0] issued_q;
  logic [31:0] committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      committed_q <= '0;
    end else begin
      if (maint_ingress_valid_o && ingress_maint_ready_i) begin
        issued_q <= issued_q + 1'b1;
      end
      if (tagpipe_maint_commit_i) begin
        committed_q <= committed_q + 1'b1;
      end
    end
  end

  // Loads of the output register with a walk operation ready, and whether
  // the walk lost the last one to a scrub step
  logic contest_q;
  logic passed_q;
  logic walker_passed;

  assign walker_passed = contest_q && (maint_ingress_op_o.op == KN_OP_SCRUB);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contest_q <= 1'b0;
      passed_q  <= 1'b0;
    end else begin
      contest_q <= walker_want && (!maint_ingress_valid_o || ingress_maint_ready_i);
      if (contest_q) begin
        passed_q <= walker_passed;
      end
    end
  end

  kn_valid_ready_chk #(
      .WIDTH($bits(kn_pipe_op_t))
  ) u_ingress_handshake (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (maint_ingress_valid_o),
      .ready_i  (ingress_maint_ready_i),
      .payload_i(maint_ingress_op_o)
  );

  a_commit_not_above_issued :
  assert property (@(posedge clk_i) disable iff (check_off) tagpipe_maint_commit_i |->
      (committed_q < issued_q))
  else $error("maintenance commit without an issued operation");

  a_replay_of_issued :
  assert property (@(posedge clk_i) disable iff (check_off) tagpipe_maint_replay_i |->
      (committed_q < issued_q))
  else $error("maintenance replay without an issued operation");

  a_snapshot_after_commits :
  assert property (@(posedge clk_i) disable iff (check_off) drain_done |->
      (committed_q == issued_q))
  else $error("tracking snapshot taken with operations outstanding");

  a_walker_not_passed_twice :
  assert property (@(posedge clk_i) disable iff (check_off) walker_passed |-> !passed_q)
  else $error("walk operation passed over by the scrubber twice in a row");

  a_done_after_snapshot :
  assert property (@(posedge clk_i) disable iff (check_off) $rose(
      maint_csr_done_o
  ) |-> $past(
      walk_complete
  ))
  else $error("command completed before its tracked writes cleared");

  a_power_down_after_snapshot :
  assert property (@(posedge clk_i) disable iff (check_off) ((maint_tagpipe_pwr_down_o & ~$past(
      maint_tagpipe_pwr_down_o
  )) != '0) |-> $past(
      walk_complete
  ))
  else $error("way powered down before its flush completed");

  a_done_falls_on_start :
  assert property (@(posedge clk_i) disable iff (check_off) $fell(
      maint_csr_done_o
  ) |-> $past(
      csr_maint_start_i
  ))
  else $error("done fell without a start");

  a_no_alloc_in_powered_down :
  assert property (@(posedge clk_i) disable iff (check_off)
      ((maint_tagpipe_alloc_ways_o & (maint_tagpipe_pwr_down_o | maint_tagpipe_way_init_o)) == '0))
  else $error("allocation allowed in a way that is down or initializing");

  a_init_only_when_released :
  assert property (@(posedge clk_i) disable iff (check_off)
      ((maint_tagpipe_way_init_o & (maint_tagpipe_pwr_down_o | maint_csr_way_power_o)) == '0))
  else $error("tag init of a way that is powered down or already in use");

  a_one_power_change :
  assert property (@(posedge clk_i) disable iff (check_off) $onehot0(maint_tagpipe_way_init_o))
  else $error("several ways initializing at once");

endmodule
