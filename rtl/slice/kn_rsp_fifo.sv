// Response buffer of one lane toward the response network. Producers push in
// any cycle, several at once; the entries were reserved before the work that
// produces them started, so a push always finds room. One entry per cycle
// leaves through the output register to a port that holds a credit, and a
// push bypasses the buffer when nothing buffered can leave. Entries of
// different ports leave in any order, since the ports reorder by slot.
module kn_rsp_fifo
  import kn_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned NUM_IN  = 2,
    parameter  int unsigned DEPTH   = KN_RSP_FIFO_DEPTH,
    parameter  int unsigned CREDITS = KN_RSP_BUF_DEPTH,
    localparam int unsigned CountW  = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_IN-1:0]                push_i,
    input logic [NUM_IN-1:0][KN_PORT_W-1:0] push_port_i,
    input logic [NUM_IN-1:0][    WIDTH-1:0] push_data_i,

    input  logic [KN_MAX_PORTS-1:0] credit_i,
    output logic                    valid_o,
    output logic [       WIDTH-1:0] data_o,
    output logic                    sent_o,
    output logic [      CountW-1:0] count_o
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0][KN_PORT_W-1:0] port_q;
  logic [DEPTH-1:0][WIDTH-1:0] data_q;
  logic [KN_MAX_PORTS-1:0] credit_avail;
  logic [KN_MAX_PORTS-1:0] credit_take;

  // Per-port credits of the network buffers
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar p = 0; p < KN_MAX_PORTS; p++) begin : g_credit
    kn_credit_cnt #(
        .DEPTH(CREDITS)
    ) u_credit (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (credit_take[p]),
        .return_i(credit_i[p]),
        .avail_o (credit_avail[p]),
        .count_o ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // Buffered entry to send
  logic [DEPTH-1:0] entry_ready;
  logic [DEPTH-1:0] entry_gnt;
  logic entry_send;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_ready[i] = valid_q[i] && credit_avail[port_q[i]];
    end
  end

  assign entry_send = |entry_ready;

  kn_rr_arb #(
      .N(DEPTH)
  ) u_entry_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (entry_ready),
      .gnt_o   (entry_gnt),
      .accept_i(entry_send)
  );

  // Bypass of one push when no buffered entry leaves
  logic [NUM_IN-1:0] bypass;
  logic [NUM_IN-1:0] store;

  always_comb begin
    bypass = '0;
    if (!entry_send) begin
      for (int unsigned j = 0; j < NUM_IN; j++) begin
        if (push_i[j] && credit_avail[push_port_i[j]] && (bypass == '0)) begin
          bypass[j] = 1'b1;
        end
      end
    end
  end

  assign store = push_i & ~bypass;

  // Output register
  logic send;
  logic [KN_PORT_W-1:0] send_port;
  logic [WIDTH-1:0] send_data;
  logic out_valid_q;
  logic [WIDTH-1:0] out_data_q;

  always_comb begin
    send_port = '0;
    send_data = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (entry_gnt[i]) begin
        send_port = port_q[i];
        send_data = data_q[i];
      end
    end
    for (int unsigned j = 0; j < NUM_IN; j++) begin
      if (bypass[j]) begin
        send_port = push_port_i[j];
        send_data = push_data_i[j];
      end
    end
  end

  assign send = entry_send || (bypass != '0);

  always_comb begin
    credit_take = '0;
    if (send) begin
      credit_take[send_port] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_data_q <= send_data;
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;
  assign sent_o  = send;

  // Free entries taken by stores in producer order. An entry sent this cycle
  // is reused from the next cycle on.
  logic [NUM_IN-1:0][DEPTH-1:0] slot;

  always_comb begin
    logic [DEPTH-1:0] taken;
    taken = valid_q;
    slot  = '0;
    for (int unsigned j = 0; j < NUM_IN; j++) begin
      if (store[j]) begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (!taken[i] && (slot[j] == '0)) begin
            slot[j][i] = 1'b1;
          end
        end
        taken = taken | slot[j];
      end
    end
  end

  logic [DEPTH-1:0] stored;

  always_comb begin
    stored = '0;
    for (int unsigned j = 0; j < NUM_IN; j++) begin
      stored = stored | slot[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (stored[i]) begin
          valid_q[i] <= 1'b1;
        end else if (entry_send && entry_gnt[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < NUM_IN; j++) begin
        if (slot[j][i]) begin
          port_q[i] <= push_port_i[j];
          data_q[i] <= push_data_i[j];
        end
      end
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      count_o = count_o + CountW'(valid_q[i]);
    end
  end

endmodule
