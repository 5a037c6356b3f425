// Port side of one response lane: a buffer RAM per slice and the allocator
// that hands each port at most one entry per cycle.
//
// A slice sends at most one flit per cycle on a lane, to any port, so all the
// per-port buffers of one slice share one 1R1W RAM, in rows of DEPTH entries
// per port. Every cycle each port picks a slice with an entry for it, and each
// slice grants one of the ports that picked it. A flit that arrives for an
// empty buffer can be granted in its arrival cycle and skips the RAM. The
// entry reaches the port one cycle after its grant, and its credit two cycles
// after, which keeps the credit loop of the pair at four cycles.
//
// We register every arriving flit before it is written, so the RAM write pins
// see only local flops and none of the port timing. The register doubles as
// the bypass register. An entry granted while its own write is still pending
// reads a copy of the write register instead of the RAM.
module kn_dist_rsp
  import kn_pkg::*;
  import kn_dist_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = KN_NUM_PORTS,
    parameter  int unsigned NUM_SLICES = KN_NUM_SLICES,
    parameter  int unsigned WIDTH      = $bits(kn_dist_rdata_t),
    parameter  int unsigned DEPTH      = KN_RSP_BUF_DEPTH,
    localparam int unsigned PtrW       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW     = $clog2(DEPTH + 1),
    localparam int unsigned PortW      = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned RowW       = PortW + PtrW
) (
    input logic clk_i,
    input logic rst_ni,

    // Flits from the slices, with their destination port
    input  logic [NUM_SLICES-1:0]                slice_rsp_valid_i,
    input  logic [NUM_SLICES-1:0][KN_PORT_W-1:0] slice_rsp_port_i,
    input  logic [NUM_SLICES-1:0][    WIDTH-1:0] slice_rsp_data_i,
    output logic [NUM_SLICES-1:0][NUM_PORTS-1:0] rsp_slice_credit_o,

    // At most one entry per port and cycle
    output logic [NUM_PORTS-1:0]            rsp_port_valid_o,
    output logic [NUM_PORTS-1:0][WIDTH-1:0] rsp_port_data_o
);

  localparam int unsigned Rows = NUM_PORTS << PtrW;

  if ((1 << PtrW) != DEPTH) begin : g_depth_check
    $error("kn_dist_rsp: DEPTH must be a power of two");
  end

  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][CountW-1:0] count_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][PtrW-1:0] wr_ptr_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0][PtrW-1:0] rd_ptr_q;

  // Arrivals, one-hot by port
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] arrive;

  // Allocation
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] req;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_req;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_pick;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_req;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] gnt;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_gnt;
  logic [NUM_PORTS-1:0] port_take;
  logic [NUM_SLICES-1:0] slice_take;
  logic [NUM_SLICES-1:0] take_stored;
  logic [NUM_SLICES-1:0] take_bypass;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] push;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] pop;

  // Write stage
  logic [NUM_SLICES-1:0] write_valid_q;
  logic [NUM_SLICES-1:0][RowW-1:0] write_row_q;
  logic [NUM_SLICES-1:0][WIDTH-1:0] write_data_q;
  logic [NUM_SLICES-1:0][WIDTH-1:0] written_data_q;
  logic [NUM_SLICES-1:0][RowW-1:0] read_row;
  logic [NUM_SLICES-1:0] forward;

  // Output stage
  logic [NUM_PORTS-1:0] port_valid_q;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] port_sel_q;
  logic [NUM_SLICES-1:0] bypass_q;
  logic [NUM_SLICES-1:0] forward_q;
  logic [NUM_SLICES-1:0][WIDTH-1:0] ram_rdata;
  logic [NUM_SLICES-1:0][WIDTH-1:0] slice_out;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] credit_early_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] credit_q;

  // Arrivals and requests. A flit for a port beyond NUM_PORTS is dropped.
  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        arrive[slice][port] = slice_rsp_valid_i[slice]
            && (slice_rsp_port_i[slice] == KN_PORT_W'(port));
        req[slice][port] = (count_q[slice][port] != '0) || arrive[slice][port];
        port_req[port][slice] = req[slice][port];
      end
    end
  end

  // Each port picks a slice
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_arb
    kn_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (port_req[port]),
        .gnt_o   (port_pick[port]),
        .accept_i(port_take[port])
    );
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        slice_req[slice][port] = port_pick[port][slice];
        port_gnt[port][slice]  = gnt[slice][port];
      end
    end
  end

  // Each slice grants one of the ports that picked it
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_arb
    kn_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (slice_req[slice]),
        .gnt_o   (gnt[slice]),
        .accept_i(1'b1)
    );
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_take
    assign port_take[port] = (port_gnt[port] != '0);
  end

  // Granted entry of each slice: the oldest stored one of the pair, or the
  // arriving flit when the pair has nothing stored
  always_comb begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      slice_take[slice]  = (gnt[slice] != '0);
      take_stored[slice] = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        pop[slice][port] = gnt[slice][port] && (count_q[slice][port] != '0);
        push[slice][port] = arrive[slice][port]
            && !(gnt[slice][port] && (count_q[slice][port] == '0));
        take_stored[slice] |= pop[slice][port];
      end
      take_bypass[slice] = slice_take[slice] && !take_stored[slice];
    end
  end

  // Pair state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (push[slice][port] != pop[slice][port]) begin
            count_q[slice][port] <= push[slice][port] ? count_q[slice][port] + 1'b1
                : count_q[slice][port] - 1'b1;
          end
          if (push[slice][port]) begin
            wr_ptr_q[slice][port] <= wr_ptr_q[slice][port] + 1'b1;
          end
          if (pop[slice][port]) begin
            rd_ptr_q[slice][port] <= rd_ptr_q[slice][port] + 1'b1;
          end
        end
      end
    end
  end

  // Write stage. Only a flit that stays in the buffer is written, and the
  // data register takes every arrival because it also feeds the bypass.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_write
    logic [PortW-1:0] arrive_port;
    logic [ RowW-1:0] arrive_row;

    assign arrive_port = PortW'(slice_rsp_port_i[slice]);
    assign arrive_row  = {arrive_port, wr_ptr_q[slice][arrive_port]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_valid_q[slice] <= 1'b0;
      end else begin
        write_valid_q[slice] <= (push[slice] != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push[slice] != '0) begin
        write_row_q[slice] <= arrive_row;
      end
      if (slice_rsp_valid_i[slice]) begin
        write_data_q[slice] <= slice_rsp_data_i[slice];
      end
      if (write_valid_q[slice]) begin
        written_data_q[slice] <= write_data_q[slice];
      end
    end
  end

  // Buffer RAMs. A pop of the row whose write is pending would read the old
  // contents, so that entry is forwarded from the written data copy.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_ram
    always_comb begin
      read_row[slice] = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (gnt[slice][port]) read_row[slice] |= {PortW'(port), rd_ptr_q[slice][port]};
      end
    end

    assign forward[slice] = take_stored[slice] && write_valid_q[slice]
        && (read_row[slice] == write_row_q[slice]);

    kn_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i     (clk_i),
        .pwr_down_i(1'b0),
        .we_i      (write_valid_q[slice]),
        .waddr_i   (write_row_q[slice]),
        .wdata_i   (write_data_q[slice]),
        .re_i      (take_stored[slice]),
        .raddr_i   (read_row[slice]),
        .rdata_o   (ram_rdata[slice])
    );
  end

  // Output source of each slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q  <= '0;
      forward_q <= '0;
    end else begin
      bypass_q  <= take_bypass;
      forward_q <= forward;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_out
    always_comb begin
      if (bypass_q[slice]) begin
        slice_out[slice] = write_data_q[slice];
      end else if (forward_q[slice]) begin
        slice_out[slice] = written_data_q[slice];
      end else begin
        slice_out[slice] = ram_rdata[slice];
      end
    end
  end

  // Port outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
      port_sel_q   <= '0;
    end else begin
      port_valid_q <= port_take;
      port_sel_q   <= port_gnt;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rsp_port_data_o[port] = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        rsp_port_data_o[port] |= slice_out[slice] & {WIDTH{port_sel_q[port][slice]}};
      end
    end
  end

  assign rsp_port_valid_o = port_valid_q;

  // Credit return, two registers after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_early_q <= '0;
      credit_q <= '0;
    end else begin
      credit_early_q <= gnt;
      credit_q <= credit_early_q;
    end
  end

  assign rsp_slice_credit_o = credit_q;

endmodule
