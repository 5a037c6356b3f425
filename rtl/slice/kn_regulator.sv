// Token-bucket regulators of the 64 partitions. One bucket is refilled every
// four cycles in turn, so each gets its rate once per 256 cycles, capped at
// its burst. A miss allocation takes one token; the balance may go negative
// by the misses already in flight, and a partition with regulation enabled
// is blocked while its balance is not positive. A configuration write
// refills the bucket to the new burst.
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

  logic [KN_PARTS-1:0] en_q;
  logic [KN_PARTS-1:0][KN_RATE_W-1:0] rate_q;
  logic [KN_PARTS-1:0][KN_BURST_W-1:0] burst_q;
  logic signed [BalanceW-1:0] balance_q[KN_PARTS];
  logic [SweepW-1:0] sweep_q;
  logic refill;
  logic [KN_PART_W-1:0] refill_part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  assign refill = (sweep_q[1:0] == 2'd0);
  assign refill_part = sweep_q[SweepW-1:2];

  // Bucket arithmetic of the partitions touched this cycle
  function automatic logic signed [BalanceW-1:0] bucket_next(
      input logic signed [BalanceW-1:0] balance, input logic add, input logic [KN_RATE_W-1:0] rate,
      input logic [KN_BURST_W-1:0] burst, input logic take);
    logic signed [BalanceW+1:0] sum;
    logic signed [BalanceW+1:0] cap;
    sum = (BalanceW + 2)'(balance);
    cap = (BalanceW + 2)'({1'b0, burst});
    if (add) begin
      sum = sum + (BalanceW + 2)'({1'b0, rate});
      if (sum > cap) begin
        sum = cap;
      end
    end
    if (take && (balance != BalanceMin)) begin
      sum = sum - 1;
    end
    return BalanceW'(sum);
  endfunction

  logic [KN_PARTS-1:0] add;
  logic [KN_PARTS-1:0] take;

  always_comb begin
    for (int unsigned p = 0; p < KN_PARTS; p++) begin
      add[p]  = refill && (refill_part == KN_PART_W'(p));
      take[p] = take_i && (take_part_i == KN_PART_W'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= '0;
      rate_q <= '0;
      burst_q <= '0;
      for (int unsigned p = 0; p < KN_PARTS; p++) begin
        balance_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < KN_PARTS; p++) begin
        if (cfg_wr_i && (cfg_idx_i == KN_PART_W'(p))) begin
          en_q[p] <= cfg_en_i;
          rate_q[p] <= cfg_rate_i;
          burst_q[p] <= cfg_burst_i;
          balance_q[p] <= BalanceW'({1'b0, cfg_burst_i});
        end else if (add[p] || take[p]) begin
          balance_q[p] <= bucket_next(balance_q[p], add[p], rate_q[p], burst_q[p], take[p]);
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
