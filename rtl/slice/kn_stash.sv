// Stash policy, found in T2: whether a write from an I/O port is a stash,
// whether it may allocate, and whether a read hit clears the stash bit. The
// stash quota is applied in T3 (kn_tp_decide), where the partition that a
// stash charges is known: its own on a miss, the line's on a hit.
module kn_stash
  import kn_pkg::*;
(
    // Reads the op code, port kind and hints
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_pipe_op_t op_t2_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic stash_t2_o,
    output logic alloc_ok_t2_o,
    output logic clear_ok_t2_o
);

  logic write;

  assign write = op_t2_i.op == KN_OP_WRITE;

  // No-allocate overrides the stash hint, and core ports never stash
  assign stash_t2_o = write && op_t2_i.io_port && op_t2_i.stash
      && (op_t2_i.hint != KN_HINT_NO_ALLOC);

  // I/O writes allocate only as stashes; other writes follow the allocation
  // hint
  always_comb begin
    if (write && op_t2_i.io_port) begin
      alloc_ok_t2_o = stash_t2_o;
    end else begin
      alloc_ok_t2_o = op_t2_i.hint != KN_HINT_NO_ALLOC;
    end
  end

  // A core read hit clears the stash bit
  assign clear_ok_t2_o = (op_t2_i.op == KN_OP_READ) && !op_t2_i.io_port;

endmodule
