// Per-partition memory byte counters of kn_mem, read over the status bus
//
// Reads and writes are counted in lines in two RAMs, one per channel, each
// updated by a read-modify-write pipeline: the event reads its partition's
// row, adds one and writes it back two cycles later, taking the sum of the
// previous event when that one wrote the same row in the cycle of the read.
// A status read uses both read ports in a cycle with no event in its first
// stage. While it waits we ask kn_mem to hold back new AR and AW valids, so
// traffic cannot starve it. A row that was never written reads as zero.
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

    // New AR and AW valids wait while this is high
    output logic stat_hold_o,

    // Status bus
    input  logic                csr_stat_req_i,
    input  kn_stat_req_t        csr_stat_req_info_i,
    output logic                stat_valid_o,
    output logic         [63:0] stat_data_o
);

  // Counted in lines, read as a 48-bit byte count
  localparam int unsigned LinesW = 42;
  localparam int unsigned Channels = 2;
  localparam int unsigned ChRead = 0;
  localparam int unsigned ChWrite = 1;

  typedef logic [LinesW-1:0] lines_t;
  typedef logic [KN_PART_W-1:0] part_t;

  // Status request, waiting for a free read slot
  logic stat_pend_q;
  part_t stat_part_q;
  logic stat_read;
  logic stat_read_q;

  // Pipeline per channel
  logic [Channels-1:0] event_in;
  part_t [Channels-1:0] part_in;
  logic [Channels-1:0] read_valid_q;
  part_t [Channels-1:0] read_part_q;
  logic [Channels-1:0] update_valid_q;
  part_t [Channels-1:0] update_part_q;
  logic [Channels-1:0] last_valid_q;
  part_t [Channels-1:0] last_part_q;
  lines_t [Channels-1:0] last_sum_q;
  logic [Channels-1:0][KN_PARTS-1:0] row_written_q;
  lines_t [Channels-1:0] ram_rdata;
  lines_t [Channels-1:0] update_sum;
  lines_t [Channels-1:0] stat_value;

  assign event_in = {wr_count_i, rd_count_i};
  assign part_in = {wr_part_i, rd_part_i};

  // A status read goes in the first cycle with no event about to read
  assign stat_read = stat_pend_q && (read_valid_q == '0);
  assign stat_hold_o = stat_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_pend_q <= 1'b0;
      stat_part_q <= '0;
      stat_read_q <= 1'b0;
    end else begin
      stat_read_q <= stat_read;
      if (csr_stat_req_i && (csr_stat_req_info_i.kind == KN_STAT_MEM_BYTES)) begin
        stat_pend_q <= 1'b1;
        stat_part_q <= csr_stat_req_info_i.part;
      end else if (stat_read) begin
        stat_pend_q <= 1'b0;
      end
    end
  end

  for (genvar ch = 0; ch < Channels; ch++) begin : g_channel
    logic   forward;
    lines_t old_value;
    logic   stat_forward;

    // Event register, then the row read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q[ch] <= 1'b0;
        read_part_q[ch] <= '0;
        update_valid_q[ch] <= 1'b0;
        update_part_q[ch] <= '0;
      end else begin
        read_valid_q[ch] <= event_in[ch];
        if (event_in[ch]) begin
          read_part_q[ch] <= part_in[ch];
        end
        update_valid_q[ch] <= read_valid_q[ch];
        if (read_valid_q[ch]) begin
          update_part_q[ch] <= read_part_q[ch];
        end
      end
    end

    kn_ram_1r1w #(
        .DEPTH(KN_PARTS),
        .WIDTH(LinesW)
    ) u_lines_ram (
        .clk_i     (clk_i),
        .pwr_down_i(1'b0),
        .we_i      (update_valid_q[ch]),
        .waddr_i   (update_part_q[ch]),
        .wdata_i   (update_sum[ch]),
        .re_i      (read_valid_q[ch] || stat_read),
        .raddr_i   (read_valid_q[ch] ? read_part_q[ch] : stat_part_q),
        .rdata_o   (ram_rdata[ch])
    );

    // Add one; the row written in the cycle of our read comes from the last sum
    assign forward = last_valid_q[ch] && (last_part_q[ch] == update_part_q[ch]);
    assign old_value = forward ? last_sum_q[ch] :
        row_written_q[ch][update_part_q[ch]] ? ram_rdata[ch] : '0;
    assign update_sum[ch] = old_value + LinesW'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid_q[ch] <= 1'b0;
        last_part_q[ch] <= '0;
        last_sum_q[ch] <= '0;
        row_written_q[ch] <= '0;
      end else begin
        last_valid_q[ch] <= update_valid_q[ch];
        if (update_valid_q[ch]) begin
          last_part_q[ch] <= update_part_q[ch];
          last_sum_q[ch] <= update_sum[ch];
          row_written_q[ch][update_part_q[ch]] <= 1'b1;
        end
      end
    end

    // Status value, with the update written in the cycle of the read
    assign stat_forward = last_valid_q[ch] && (last_part_q[ch] == stat_part_q);
    assign stat_value[ch] = stat_forward ? last_sum_q[ch] :
        row_written_q[ch][stat_part_q] ? ram_rdata[ch] : '0;
  end

  // Status answer in the cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_o <= 1'b0;
      stat_data_o  <= '0;
    end else begin
      stat_valid_o <= stat_read_q;
      if (stat_read_q) begin
        stat_data_o <= 64'({stat_value[ChRead] + stat_value[ChWrite], KN_OFFS_W'(0)});
      end
    end
  end

endmodule
