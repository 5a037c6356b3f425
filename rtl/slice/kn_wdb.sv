// Write-data buffer: 32 lines in a 1R1W RAM written at the pick, with a free
// bitmap that hands out the lowest free line
module kn_wdb
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                     avail_o,
    output logic      [KN_WDB_W-1:0] alloc_idx_o,
    input  logic                     alloc_i,
    input  kn_wdata_t                alloc_data_i,

    input logic                free_a_i,
    input logic [KN_WDB_W-1:0] free_a_idx_i,
    input logic                free_b_i,
    input logic [KN_WDB_W-1:0] free_b_idx_i,

    input  logic                     rd_i,
    input  logic      [KN_WDB_W-1:0] rd_idx_i,
    output kn_wdata_t                rd_data_o
);

  logic [KN_WDB_DEPTH-1:0] free_q;

  always_comb begin
    alloc_idx_o = '0;
    for (int i = KN_WDB_DEPTH - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        alloc_idx_o = KN_WDB_W'(i);
      end
    end
  end

  assign avail_o = |free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else if (alloc_i || free_a_i || free_b_i) begin
      for (int unsigned i = 0; i < KN_WDB_DEPTH; i++) begin
        if ((free_a_i && (free_a_idx_i == KN_WDB_W'(i)))
            || (free_b_i && (free_b_idx_i == KN_WDB_W'(i)))) begin
          free_q[i] <= 1'b1;
        end else if (alloc_i && (alloc_idx_o == KN_WDB_W'(i))) begin
          free_q[i] <= 1'b0;
        end
      end
    end
  end

  kn_ram_1r1w #(
      .DEPTH(KN_WDB_DEPTH),
      .WIDTH($bits(kn_wdata_t))
  ) u_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (alloc_i),
      .waddr_i   (alloc_idx_o),
      .wdata_i   (alloc_data_i),
      .re_i      (rd_i),
      .raddr_i   (rd_idx_i),
      .rdata_o   (rd_data_o)
  );

endmodule
