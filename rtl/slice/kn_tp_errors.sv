// Tag error events. T4 pushes one record per lookup that found errors, with
// the failing ways as masks, and we send one event per way toward the error
// log, uncorrectable ways first. The pipe cannot stall, so T3 replays a
// lookup with errors whenever its record would not find a free entry.
module kn_tp_errors
  import kn_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Record of the lookup in T4
    input  logic [    SET_W-1:0] set_t4_i,
    input  logic [KN_LINE_W-1:0] line_t4_i,
    input  logic [  KN_WAYS-1:0] ce_t4_i,
    input  logic [  KN_WAYS-1:0] ue_t4_i,
    output logic                 full_t3_o,

    // Events toward the error log
    output logic    err_valid_o,
    output kn_err_t err_o,
    input  logic    err_ready_i
);

  localparam int unsigned RecW = SET_W + KN_LINE_W + 2 * KN_WAYS;

  typedef struct packed {
    logic [SET_W-1:0]     set;
    logic [KN_LINE_W-1:0] line;
    logic [KN_WAYS-1:0]   ce;
    logic [KN_WAYS-1:0]   ue;
  } err_rec_t;

  err_rec_t push_rec;
  err_rec_t head;
  logic push;
  // Never full at a push, see full_t3_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CountW-1:0] fifo_count;
  logic fifo_empty;
  logic fifo_pop;
  logic cur_valid_q;
  err_rec_t cur_q;
  logic [KN_WAYS-1:0] ways;
  logic [KN_WAYS-1:0] first;
  logic [KN_WAY_W-1:0] way;
  logic last;

  assign push = (ce_t4_i | ue_t4_i) != '0;
  assign push_rec = '{set: set_t4_i, line: line_t4_i, ce: ce_t4_i, ue: ue_t4_i};

  // Room for a record pushed from T3 next cycle, counting the push of T4
  assign full_t3_o = (fifo_count + CountW'(push)) >= CountW'(DEPTH);

  kn_fifo #(
      .WIDTH(RecW),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_rec),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // One way per event
  assign ways = (cur_q.ue != '0) ? cur_q.ue : cur_q.ce;
  assign first = ways & ~(ways - 1'b1);
  assign last = ((cur_q.ue | cur_q.ce) & ~first) == '0;
  assign fifo_pop = !fifo_empty && (!cur_valid_q || (err_ready_i && last));

  always_comb begin
    way = '0;
    for (int unsigned index = 0; index < KN_WAYS; index++) begin
      if (first[index]) begin
        way = KN_WAY_W'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (fifo_pop) begin
      cur_valid_q <= 1'b1;
    end else if (err_ready_i && last) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      cur_q <= head;
    end else if (cur_valid_q && err_ready_i) begin
      cur_q.ue <= cur_q.ue & ~((cur_q.ue != '0) ? first : '0);
      cur_q.ce <= cur_q.ce & ~((cur_q.ue == '0) ? first : '0);
    end
  end

  assign err_valid_o = cur_valid_q;
  assign err_o = '{
          kind: (cur_q.ue != '0) ? KN_ERR_TAG_UE : KN_ERR_TAG_CE,
          set: KN_SET_W_MAX'(cur_q.set),
          way: way,
          line: cur_q.line,
          granule: '0,
          scrub: 1'b0,
          resp: (cur_q.ue != '0) ? KN_RESP_SLVERR : KN_RESP_OKAY
      };

endmodule
