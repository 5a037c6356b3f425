// Stash policy in T3: whether a write from an I/O port is a stash, whether it
// may allocate or set the stash bit under its partition's stash quota, and
// when a core read hit clears the stash bit.
module kn_stash
  import kn_pkg::*;
(
    // Reads the op code, port kind and hints
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_pipe_op_t op_t3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        stash_over_t3_i,
    input logic        hit_t3_i,
    input logic        hit_stash_bit_t3_i,

    output logic stash_t3_o,
    output logic alloc_ok_t3_o,
    output logic set_bit_t3_o,
    output logic clear_bit_t3_o
);

  logic write;

  assign write = op_t3_i.op == KN_OP_WRITE;

  // No-allocate overrides the stash hint, and core ports never stash
  assign stash_t3_o = write && op_t3_i.io_port && op_t3_i.stash
      && (op_t3_i.hint != KN_HINT_NO_ALLOC);

  // I/O writes allocate only as stashes under the stash quota; other writes
  // follow the allocation hint
  always_comb begin
    if (write && op_t3_i.io_port) begin
      alloc_ok_t3_o = stash_t3_o && !stash_over_t3_i;
    end else begin
      alloc_ok_t3_o = op_t3_i.hint != KN_HINT_NO_ALLOC;
    end
  end

  assign set_bit_t3_o = hit_t3_i && stash_t3_o && !stash_over_t3_i && !hit_stash_bit_t3_i;
  assign clear_bit_t3_o = hit_t3_i && (op_t3_i.op == KN_OP_READ) && !op_t3_i.io_port
      && hit_stash_bit_t3_i;

endmodule
