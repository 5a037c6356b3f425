// Flop-based FIFO with push/pop and full/empty flags.
//
// A push is taken when push_i is high and full_o is low, and a pop when pop_i
// is high and empty_o is low; data_o shows the oldest entry whenever empty_o is
// low. With FALL_THROUGH set, a push into an empty FIFO appears on data_o in
// the same cycle and can be popped at once without being stored, so empty_o and
// data_o then depend combinationally on push_i and data_i. count_o is the
// number of stored entries and does not include such a bypassed push.
module kn_fifo #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned DEPTH        = 4,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned CountW       = $clog2(DEPTH + 1),
    localparam int unsigned IndexW       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ WIDTH-1:0] data_i,
    output logic              full_o,
    input  logic              pop_i,
    output logic [ WIDTH-1:0] data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [IndexW-1:0] LastIndex = IndexW'(DEPTH - 1);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [IndexW-1:0] write_index_q;
  logic [IndexW-1:0] read_index_q;
  logic [CountW-1:0] count_q;
  logic stored_empty;
  logic bypass;
  logic write_en;
  logic read_en;

  assign stored_empty = (count_q == '0);
  assign full_o = (count_q == CountW'(DEPTH));

  // Bypass of an empty FIFO
  assign bypass = FALL_THROUGH && stored_empty && push_i && pop_i;
  assign empty_o = stored_empty && !(FALL_THROUGH && push_i);
  assign data_o = (FALL_THROUGH && stored_empty) ? data_i : storage_q[read_index_q];

  assign write_en = push_i && !full_o && !bypass;
  assign read_en = pop_i && !stored_empty;

  // Storage
  always_ff @(posedge clk_i) begin
    if (write_en) begin
      storage_q[write_index_q] <= data_i;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
    end else if (write_en) begin
      write_index_q <= (write_index_q == LastIndex) ? '0 : write_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
    end else if (read_en) begin
      read_index_q <= (read_index_q == LastIndex) ? '0 : read_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (write_en != read_en) begin
      count_q <= write_en ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count_o = count_q;

endmodule
