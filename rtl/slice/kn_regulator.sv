// Token-bucket regulators of the 64 partitions. One bucket is refilled every
// four cycles in turn, so each gets its rate once per 256 cycles, capped at
// its burst. A miss allocation takes one token, and a partition with
// regulation enabled is blocked while its balance is not positive. Rate and
// burst sit in a small RAM read one cycle ahead of the refill, and the bucket
// arithmetic is shared: one adder for the refill and one decrement for the
// take, whatever the partitions.
module kn_regulator
  import kn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  cfg_wr_i,
    input logic [ KN_PART_W-1:0] cfg_idx_i,
    input logic                  cfg_en_i,
    input logic [ KN_RATE_W-1:0] cfg_rate_i,
    input logic [KN_BURST_W-1:0] cfg_burst_i,

    input logic                 take_i,
    input logic [KN_PART_W-1:0] take_part_i,

    output logic [KN_PARTS-1:0] blocked_o
);

  localparam int unsigned BalanceW = 16;
  localparam int unsigned SweepW = KN_PART_W + 2;
  localparam logic signed [BalanceW-1:0] BalanceMin = {1'b1, {(BalanceW - 1) {1'b0}}};

  typedef struct packed {
    logic [KN_RATE_W-1:0]  rate;
    logic [KN_BURST_W-1:0] burst;
  } bucket_cfg_t;

  // Sweep: refill in phase 0, configuration read in phase 3
  logic [SweepW-1:0] sweep_q;
  logic refill;
  logic [KN_PART_W-1:0] refill_part;
  logic cfg_rd;
  logic [KN_PART_W-1:0] cfg_rd_part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  assign refill = (sweep_q[1:0] == 2'd0);
  assign refill_part = sweep_q[SweepW-1:2];
  assign cfg_rd = (sweep_q[1:0] == 2'd3);
  assign cfg_rd_part = refill_part + 1'b1;

  // Rate and burst
  bucket_cfg_t cfg_wr_row;
  bucket_cfg_t cfg_rd_row;

  assign cfg_wr_row = '{rate: cfg_rate_i, burst: cfg_burst_i};

  kn_ram_1r1w #(
      .DEPTH(KN_PARTS),
      .WIDTH($bits(bucket_cfg_t))
  ) u_cfg_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (cfg_wr_i),
      .waddr_i   (cfg_idx_i),
      .wdata_i   (cfg_wr_row),
      .re_i      (cfg_rd),
      .raddr_i   (cfg_rd_part),
      .rdata_o   (cfg_rd_row)
  );

  // A write in the read cycle is not in the read data, so it is kept for
  // the refill that follows
  logic cfg_fwd_q;
  bucket_cfg_t cfg_fwd_row_q;
  bucket_cfg_t refill_cfg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_fwd_q <= 1'b0;
    end else begin
      cfg_fwd_q <= cfg_rd && cfg_wr_i && (cfg_idx_i == cfg_rd_part);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_wr_i) begin
      cfg_fwd_row_q <= cfg_wr_row;
    end
  end

  assign refill_cfg = cfg_fwd_q ? cfg_fwd_row_q : cfg_rd_row;

  // Balances and enables
  logic [KN_PARTS-1:0] en_q;
  logic signed [KN_PARTS-1:0][BalanceW-1:0] balance_q;

  // Refill with the take folded in when both hit one partition
  logic signed [BalanceW-1:0] refill_balance;
  logic signed [BalanceW-1:0] refill_next;
  logic signed [BalanceW-1:0] take_balance;
  logic signed [BalanceW-1:0] take_next;
  logic take_same;

  assign refill_balance = balance_q[refill_part];
  assign take_balance = balance_q[take_part_i];
  assign take_same = take_i && (take_part_i == refill_part);

  always_comb begin
    logic signed [BalanceW+1:0] sum;
    logic signed [BalanceW+1:0] cap;
    sum = (BalanceW + 2)'(refill_balance) + (BalanceW + 2)'({1'b0, refill_cfg.rate});
    cap = (BalanceW + 2)'({1'b0, refill_cfg.burst});
    if (sum > cap) begin
      sum = cap;
    end
    if (take_same && (refill_balance != BalanceMin)) begin
      sum = sum - 1;
    end
    refill_next = BalanceW'(sum);
  end

  assign take_next = (take_balance == BalanceMin) ? take_balance : take_balance - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= '0;
      balance_q <= '0;
    end else begin
      for (int unsigned p = 0; p < KN_PARTS; p++) begin
        if (cfg_wr_i && (cfg_idx_i == KN_PART_W'(p))) begin
          en_q[p] <= cfg_en_i;
          balance_q[p] <= BalanceW'({1'b0, cfg_burst_i});
        end else if (refill && (refill_part == KN_PART_W'(p))) begin
          balance_q[p] <= refill_next;
        end else if (take_i && (take_part_i == KN_PART_W'(p))) begin
          balance_q[p] <= take_next;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < KN_PARTS; p++) begin
      blocked_o[p] = en_q[p] && (balance_q[p][BalanceW-1] || (balance_q[p] == '0));
    end
  end

endmodule
