// Response buffers of one port, one per slice, drained round-robin.
//
// Every slice has its own FIFO, so a slice that holds a credit can always
// push. One entry leaves per cycle whatever the port's R and B channels do,
// because the ROB slot or tracker entry was reserved before the request went
// out. The credit pulse of a pop is registered toward the slice.
module kn_rsp_buf #(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_SLICES-1:0]            slice_buf_valid_i,
    input logic [NUM_SLICES-1:0][WIDTH-1:0] slice_buf_data_i,

    output logic             buf_drain_valid_o,
    output logic [WIDTH-1:0] buf_drain_data_o,

    output logic [NUM_SLICES-1:0] buf_slice_credit_o
);

  logic [NUM_SLICES-1:0] fifo_empty;
  logic [NUM_SLICES-1:0] drain_gnt;
  logic [NUM_SLICES-1:0][WIDTH-1:0] fifo_head;
  logic [NUM_SLICES-1:0] credit_q;

  // Per-slice FIFOs
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    /* verilator lint_off PINCONNECTEMPTY */
    kn_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (slice_buf_valid_i[slice]),
        .data_i (slice_buf_data_i[slice]),
        .full_o (),
        .pop_i  (drain_gnt[slice]),
        .data_o (fifo_head[slice]),
        .empty_o(fifo_empty[slice]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Drain arbiter
  kn_rr_arb #(
      .N(NUM_SLICES)
  ) u_drain_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (~fifo_empty),
      .gnt_o   (drain_gnt),
      .accept_i(1'b1)
  );

  always_comb begin
    buf_drain_data_o = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      buf_drain_data_o |= fifo_head[slice] & {WIDTH{drain_gnt[slice]}};
    end
  end

  assign buf_drain_valid_o = |drain_gnt;

  // Credit return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= drain_gnt;
    end
  end

  assign buf_slice_credit_o = credit_q;

endmodule
