// Exclusive monitors: 64 entries keyed by request port and AXI ID, each
// holding one line. T2 looks them up, T3 corrects the lookup against the
// sets and clears of the operations in T4 and T5, and T4 commits. A set
// reuses the pair's own entry, else a free one, else the least recently set
// entry, tracked by a rank per entry (0 is the oldest).
module kn_atomic
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup in T2
    input  logic [   KN_LINE_W-1:0] line_t2_i,
    input  logic [   KN_PORT_W-1:0] port_t2_i,
    input  logic [     KN_ID_W-1:0] id_t2_i,
    output logic [KN_EXCL_MONS-1:0] match_t2_o,

    // Check in T3 against the operations in T4 and T5
    input  logic [KN_EXCL_MONS-1:0] match_t3_i,
    input  logic [   KN_PORT_W-1:0] port_t3_i,
    input  logic [     KN_ID_W-1:0] id_t3_i,
    input  logic                    same_line_t4_i,
    input  logic                    same_line_t5_i,
    input  logic                    set_t5_i,
    input  logic                    clear_t5_i,
    input  logic [   KN_PORT_W-1:0] port_t5_i,
    input  logic [     KN_ID_W-1:0] id_t5_i,
    input  logic [KN_EXCL_MONS-1:0] set_onehot_t5_i,
    output logic                    excl_ok_t3_o,

    // Commit in T4
    input  logic                    set_t4_i,
    input  logic                    clear_t4_i,
    input  logic [   KN_LINE_W-1:0] line_t4_i,
    input  logic [   KN_PORT_W-1:0] port_t4_i,
    input  logic [     KN_ID_W-1:0] id_t4_i,
    output logic [KN_EXCL_MONS-1:0] set_onehot_t4_o
);

  localparam int unsigned RankW = $clog2(KN_EXCL_MONS);

  logic [KN_EXCL_MONS-1:0] valid_q;
  logic [KN_EXCL_MONS-1:0][KN_PORT_W-1:0] port_q;
  logic [KN_EXCL_MONS-1:0][KN_ID_W-1:0] id_q;
  logic [KN_EXCL_MONS-1:0][KN_LINE_W-1:0] line_q;
  logic [KN_EXCL_MONS-1:0][RankW-1:0] rank_q;

  // Lookup
  always_comb begin
    for (int unsigned mon = 0; mon < KN_EXCL_MONS; mon++) begin
      match_t2_o[mon] = valid_q[mon] && (port_q[mon] == port_t2_i) && (id_q[mon] == id_t2_i)
          && (line_q[mon] == line_t2_i);
    end
  end

  // Entry that a set in T4 takes
  logic [KN_EXCL_MONS-1:0] pair_t4;
  logic [KN_EXCL_MONS-1:0] oldest;
  logic [KN_EXCL_MONS-1:0] take_from;
  logic [KN_EXCL_MONS-1:0] take;
  logic [KN_EXCL_MONS-1:0] line_t4;

  always_comb begin
    for (int unsigned mon = 0; mon < KN_EXCL_MONS; mon++) begin
      pair_t4[mon] = valid_q[mon] && (port_q[mon] == port_t4_i) && (id_q[mon] == id_t4_i);
      line_t4[mon] = valid_q[mon] && (line_q[mon] == line_t4_i);
      oldest[mon]  = rank_q[mon] == '0;
    end
  end

  assign take_from = (pair_t4 != '0) ? pair_t4 : ((valid_q != '1) ? ~valid_q : oldest);
  assign take = take_from & ~(take_from - 1'b1);
  assign set_onehot_t4_o = set_t4_i ? take : '0;

  // Check: replay the effects of the T5 and then the T4 operation
  logic [KN_EXCL_MONS-1:0] after_t5;
  logic [KN_EXCL_MONS-1:0] after_t4;

  always_comb begin
    after_t5 = match_t3_i;
    if (clear_t5_i && same_line_t5_i) begin
      after_t5 = '0;
    end
    if (set_t5_i) begin
      after_t5 = after_t5 & ~set_onehot_t5_i;
      if ((port_t5_i == port_t3_i) && (id_t5_i == id_t3_i) && same_line_t5_i) begin
        after_t5 = after_t5 | set_onehot_t5_i;
      end
    end
    after_t4 = after_t5;
    if (clear_t4_i && same_line_t4_i) begin
      after_t4 = '0;
    end
    if (set_t4_i) begin
      after_t4 = after_t4 & ~take;
      if ((port_t4_i == port_t3_i) && (id_t4_i == id_t3_i) && same_line_t4_i) begin
        after_t4 = after_t4 | take;
      end
    end
  end

  assign excl_ok_t3_o = after_t4 != '0;

  // Commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (set_t4_i || clear_t4_i) begin
      valid_q <= (valid_q & ~(clear_t4_i ? line_t4 : '0)) | (set_t4_i ? take : '0);
    end
  end

  for (genvar mon = 0; mon < KN_EXCL_MONS; mon++) begin : g_mon
    always_ff @(posedge clk_i) begin
      if (set_t4_i && take[mon]) begin
        port_q[mon] <= port_t4_i;
        id_q[mon]   <= id_t4_i;
        line_q[mon] <= line_t4_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rank_q[mon] <= RankW'(mon);
      end else if (set_t4_i) begin
        if (take[mon]) begin
          rank_q[mon] <= '1;
        end else if (rank_q[mon] > rank_q[set_index]) begin
          rank_q[mon] <= rank_q[mon] - 1'b1;
        end
      end
    end
  end

  logic [RankW-1:0] set_index;

  always_comb begin
    set_index = '0;
    for (int unsigned mon = 0; mon < KN_EXCL_MONS; mon++) begin
      if (take[mon]) begin
        set_index = RankW'(mon);
      end
    end
  end

endmodule
