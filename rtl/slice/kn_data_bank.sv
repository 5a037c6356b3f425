// One data bank: the in-order queue of tag-pipe operations to the bank, the
// bank command register and the rows, kept as one 1RW sub-array per way so
// that a powered-down way is never enabled. A command decided in one cycle
// reaches the RAM pins from a register in the next, and the row read is
// registered behind the way select, so the macros have flops on both sides.
// The queue is searched by row for the RMW locks reported in T2 and for fills
// that must not pass an older access to their row.
module kn_data_bank
  import kn_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned FILL_SLOTS = 4,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned ROW_W = SET_W - KN_BANK_W,
    localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation queue
    input  logic                     push_i,
    input  kn_data_op_t              push_op_i,
    input  logic                     pop_i,
    output logic                     head_valid_o,
    output kn_data_op_t              head_op_o,
    output logic        [CountW-1:0] count_o,

    // Row searches
    input  logic [     SET_W-1:0]               lock_set_i,
    output logic [   KN_WAYS-1:0]               lock_ways_o,
    input  logic [FILL_SLOTS-1:0][   SET_W-1:0] fill_set_i,
    input  logic [FILL_SLOTS-1:0][KN_WAY_W-1:0] fill_way_i,
    output logic [FILL_SLOTS-1:0]               fill_conflict_o,

    // Bank command of the next cycle
    input  logic [ KN_WAYS-1:0] pwr_down_i,
    input  logic                access_i,
    input  logic                write_i,
    input  logic                load_i,
    input  logic [   ROW_W-1:0] row_i,
    input  logic [KN_WAY_W-1:0] way_i,
    input  logic [KN_ROW_W-1:0] wdata_i,
    output logic [KN_ROW_W-1:0] rdata_o
);

  localparam int unsigned Rows = NUM_SETS / KN_BANKS;
  localparam int unsigned IndexW = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(QUEUE_DEPTH - 1);

  kn_data_op_t entry_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] entry_valid_q;
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic push_en;
  logic pop_en;

  assign push_en = push_i;
  assign pop_en  = pop_i && entry_valid_q[head_q];

  // Queue storage
  always_ff @(posedge clk_i) begin
    if (push_en) begin
      entry_q[tail_q] <= push_op_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (push_en || pop_en) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (push_en && (tail_q == IndexW'(i))) begin
          entry_valid_q[i] <= 1'b1;
        end else if (pop_en && (head_q == IndexW'(i))) begin
          entry_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (pop_en) begin
      head_q <= (head_q == LastIndex) ? '0 : head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (push_en) begin
      tail_q <= (tail_q == LastIndex) ? '0 : tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push_en != pop_en) begin
      count_q <= push_en ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // The low bits of a line address are its set, so the queue gives them from
  // the set and holds only the tag bits
  always_comb begin
    head_op_o = entry_q[head_q];
    head_op_o.line[SET_W-1:0] = entry_q[head_q].set[SET_W-1:0];
  end

  assign head_valid_o = entry_valid_q[head_q];
  assign count_o = count_q;

  // Queued RMW rows of the looked-up set
  always_comb begin
    lock_ways_o = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (entry_valid_q[i] && ((entry_q[i].dop == KN_DOP_RMW) || (entry_q[i].dop == KN_DOP_ECC_FIX))
          && (entry_q[i].set[SET_W-1:0] == lock_set_i)) begin
        lock_ways_o[entry_q[i].way] = 1'b1;
      end
    end
  end

  // Queued accesses to a fill's row
  always_comb begin
    fill_conflict_o = '0;
    for (int unsigned f = 0; f < FILL_SLOTS; f++) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (entry_valid_q[i] && (entry_q[i].dop != KN_DOP_NONE)
            && (entry_q[i].dop != KN_DOP_WRITE_AROUND)
            && (entry_q[i].set[SET_W-1:0] == fill_set_i[f])
            && (entry_q[i].way == fill_way_i[f])) begin
          fill_conflict_o[f] = 1'b1;
        end
      end
    end
  end

  // Bank command register
  logic cmd_access_q;
  logic cmd_write_q;
  logic [ROW_W-1:0] cmd_row_q;
  logic [KN_WAYS-1:0] cmd_way_en_q;
  logic [KN_WAY_W-1:0] cmd_way_q;
  logic [KN_ROW_W-1:0] cmd_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_access_q <= 1'b0;
      cmd_way_en_q <= '0;
    end else begin
      cmd_access_q <= access_i;
      for (int unsigned w = 0; w < KN_WAYS; w++) begin
        cmd_way_en_q[w] <= access_i && (way_i == KN_WAY_W'(w));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_i) begin
      cmd_write_q <= write_i;
      cmd_row_q   <= row_i;
      cmd_way_q   <= way_i;
    end
    if (load_i) begin
      cmd_wdata_q <= wdata_i;
    end
  end

  // Way sub-arrays
  logic [KN_WAYS-1:0][KN_ROW_W-1:0] way_rdata;
  logic [KN_WAY_W-1:0] read_way_q;
  logic row_load_q;
  logic [KN_ROW_W-1:0] row_q;

  for (genvar w = 0; w < KN_WAYS; w++) begin : g_way
    kn_ram_1rw #(
        .DEPTH(Rows),
        .WIDTH(KN_ROW_W)
    ) u_ram (
        .clk_i     (clk_i),
        .pwr_down_i(pwr_down_i[w]),
        .en_i      (cmd_way_en_q[w]),
        .we_i      (cmd_write_q),
        .addr_i    (cmd_row_q),
        .wdata_i   (cmd_wdata_q),
        .rdata_o   (way_rdata[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_way_q <= '0;
    end else if (cmd_access_q && !cmd_write_q) begin
      read_way_q <= cmd_way_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_load_q <= 1'b0;
    end else begin
      row_load_q <= cmd_access_q && !cmd_write_q;
    end
  end

  // Row register; the ECC check runs from it in the next cycle
  always_ff @(posedge clk_i) begin
    if (row_load_q) begin
      row_q <= way_rdata[read_way_q];
    end
  end

  assign rdata_o = row_q;

endmodule
