// Replay queue alone, with the operation fields that the tests set as plain ports
module kn_replay_q_tb
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // T4
    input logic                 push_i,
    input logic [          3:0] push_cause_i,
    input logic [KN_LINE_W-1:0] push_line_i,
    input logic [ KN_AGE_W-1:0] push_age_i,

    // Ingress
    output logic                   out_valid_o,
    output logic [ KN_AGE_W-1:0]   out_age_o,
    output logic [KN_REPLAY_W-1:0] pick_slot_o,
    input  logic                   pop_i,

    // MSHR retirement event
    input logic                 retire_i,
    input logic [KN_LINE_W-1:0] retire_line_i
);

  kn_tp_replay_t push_entry;
  kn_pipe_op_t out_op;

  always_comb begin
    push_entry = '0;
    push_entry.op.op = KN_OP_READ;
    push_entry.op.line = push_line_i;
    push_entry.op.age = push_age_i;
    push_entry.cause = kn_replay_e'(push_cause_i);
  end

  assign out_age_o = out_op.age;

  // T1 and T2 ages of the popped operations, for the lookup that the
  // checker compares with the queue
  logic [1:0][KN_AGE_W-1:0] flight_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_age_q <= '0;
    end else begin
      flight_age_q <= {flight_age_q[0], out_op.age};
    end
  end

  kn_replay_q u_replay_q (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (push_i),
      .push_entry_i        (push_entry),
      .out_valid_o         (out_valid_o),
      .out_op_o            (out_op),
      .out_cause_o         (),
      .pop_i               (pop_i),
      .lookup_by_line_t2_i (1'b0),
      .lookup_line_t2_i    ('0),
      .lookup_age_t2_i     (flight_age_q[1]),
      .lookup_match_t2_o   (),
      .free_count_o        (),
      .rsv_valid_o         (),
      .rsv_slot_o          (),
      .pick_slot_o         (pick_slot_o),
      .flight_slot_o       (),
      .older_o             (),
      .mshr_free_count_i   ('0),
      .mem_wb_free_count_i ('0),
      .mem_trk_free_count_i('0),
      .data_rsp_free_i     ('0),
      .data_ack_free_i     ('0),
      .data_merge_wait_i   (1'b0),
      .mshr_retire_i       (retire_i),
      .mshr_retire_line_i  (retire_line_i),
      .mem_fill_i          (1'b0),
      .mem_fill_err_i      (1'b0),
      .data_merge_done_i   (1'b0),
      .data_merge_err_i    (1'b0),
      .mem_wb_freed_i      (1'b0),
      .mem_trk_freed_i     (1'b0),
      .mem_trk_freed_line_i('0),
      .data_rmw_done_i     (1'b0),
      .data_rmw_done_set_i ('0),
      .data_rsp_freed_i    (1'b0),
      .backstop_count_o    ()
  );

endmodule
