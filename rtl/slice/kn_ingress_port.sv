// Destination buffers of one request port: read and write header FIFOs, the
// two-line write-data buffer, and the registered credit pulses
module kn_ingress_port
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        rd_valid_i,
    input  kn_req_hdr_t rd_hdr_i,
    input  logic        wr_valid_i,
    input  kn_req_hdr_t wr_hdr_i,
    input  kn_wdata_t   wr_data_i,
    output logic        rd_credit_o,
    output logic        wr_credit_o,
    output logic        wdata_credit_o,

    output logic        rd_head_valid_o,
    output kn_req_hdr_t rd_head_o,
    input  logic        rd_pop_i,
    output logic        wr_head_valid_o,
    output kn_req_hdr_t wr_head_o,
    output kn_wdata_t   wr_data_o,
    input  logic        wr_pop_i
);

  logic rd_empty;
  logic wr_empty;
  logic data_empty;
  logic rd_credit_q;
  logic wr_credit_q;

  // The credits keep every push within the depth, which the FIFO checker
  // asserts, so the full flags and counts are left open
  /* verilator lint_off PINCONNECTEMPTY */
  kn_fifo #(
      .WIDTH($bits(kn_req_hdr_t)),
      .DEPTH(KN_REQ_FIFO_DEPTH)
  ) u_rd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_valid_i),
      .data_i (rd_hdr_i),
      .full_o (),
      .pop_i  (rd_pop_i),
      .data_o (rd_head_o),
      .empty_o(rd_empty),
      .count_o()
  );

  kn_fifo #(
      .WIDTH($bits(kn_req_hdr_t)),
      .DEPTH(KN_REQ_FIFO_DEPTH)
  ) u_wr_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wr_valid_i),
      .data_i (wr_hdr_i),
      .full_o (),
      .pop_i  (wr_pop_i),
      .data_o (wr_head_o),
      .empty_o(wr_empty),
      .count_o()
  );

  kn_fifo #(
      .WIDTH($bits(kn_wdata_t)),
      .DEPTH(KN_WDATA_BUF_DEPTH)
  ) u_data_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wr_valid_i),
      .data_i (wr_data_i),
      .full_o (),
      .pop_i  (wr_pop_i),
      .data_o (wr_data_o),
      .empty_o(data_empty),
      .count_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign rd_head_valid_o = !rd_empty;
  assign wr_head_valid_o = !wr_empty && !data_empty;

  // Credits return one cycle after the pop; the data credit leaves with the
  // write credit because the line moves into the WDB at the pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_credit_q <= 1'b0;
      wr_credit_q <= 1'b0;
    end else begin
      rd_credit_q <= rd_pop_i;
      wr_credit_q <= wr_pop_i;
    end
  end

  assign rd_credit_o = rd_credit_q;
  assign wr_credit_o = wr_credit_q;
  assign wdata_credit_o = wr_credit_q;

endmodule
