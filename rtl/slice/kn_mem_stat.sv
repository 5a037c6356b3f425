// Per-partition memory byte counters of kn_mem, read over the status bus
module kn_mem_stat
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AR and AW handshakes
    input logic                 rd_count_i,
    input logic [KN_PART_W-1:0] rd_part_i,
    input logic                 wr_count_i,
    input logic [KN_PART_W-1:0] wr_part_i,

    // Status bus
    input  logic                csr_stat_req_i,
    input  kn_stat_req_t        csr_stat_req_info_i,
    output logic                stat_valid_o,
    output logic         [63:0] stat_data_o
);

  // Counted in lines, read as a 48-bit byte count
  localparam int unsigned LinesW = 42;

  logic [LinesW-1:0] lines_q[KN_PARTS];
  logic rd_q;
  logic wr_q;
  logic [KN_PART_W-1:0] rd_part_q;
  logic [KN_PART_W-1:0] wr_part_q;
  logic same_part;
  logic [LinesW-1:0] rd_sum;
  logic [LinesW-1:0] wr_sum;

  // Events are registered, then added with one adder per channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q      <= 1'b0;
      wr_q      <= 1'b0;
      rd_part_q <= '0;
      wr_part_q <= '0;
    end else begin
      rd_q <= rd_count_i;
      wr_q <= wr_count_i;
      if (rd_count_i) begin
        rd_part_q <= rd_part_i;
      end
      if (wr_count_i) begin
        wr_part_q <= wr_part_i;
      end
    end
  end

  assign same_part = rd_q && wr_q && (rd_part_q == wr_part_q);
  assign rd_sum = lines_q[rd_part_q] + LinesW'(1) + LinesW'(same_part);
  assign wr_sum = lines_q[wr_part_q] + LinesW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < KN_PARTS; p++) begin
        lines_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < KN_PARTS; p++) begin
        if (rd_q && rd_part_q == KN_PART_W'(p)) begin
          lines_q[p] <= rd_sum;
        end else if (wr_q && wr_part_q == KN_PART_W'(p)) begin
          lines_q[p] <= wr_sum;
        end
      end
    end
  end

  // Status answer one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_o <= 1'b0;
      stat_data_o  <= '0;
    end else begin
      stat_valid_o <= csr_stat_req_i && (csr_stat_req_info_i.kind == KN_STAT_MEM_BYTES);
      if (csr_stat_req_i) begin
        stat_data_o <= 64'({lines_q[csr_stat_req_info_i.part], KN_OFFS_W'(0)});
      end
    end
  end

endmodule
