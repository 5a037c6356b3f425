// Write-back data buffer of kn_mem: line data of every memory write, the W
// beats and the read-after-evict copies
//
// An entry holds the line and strobes of one write in a RAM from its
// allocation in T4 until its W beat is accepted. kn_mem_trk picks in each
// cycle whether the RAM's read port serves a W beat or a forward copy. A W
// beat is shown straight from the RAM read register; when a forward copy
// needs the port while that beat waits for WREADY, the beat moves to a spill
// register first.
module kn_mem_wb
  import kn_pkg::*;
#(
    parameter int unsigned WB_DEPTH = KN_WB_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and forward pin in T4
    input  logic               alloc_i,
    output logic [KN_WB_W-1:0] wb_idx_o,
    output logic [  KN_WB_W:0] wb_free_count_o,
    input  logic               pin_i,
    input  logic [KN_WB_W-1:0] pin_idx_i,

    // Line data into an entry
    input logic        wb_valid_i,
    input kn_wb_data_t wb_i,

    // Read port, as picked by the write issue
    input logic               issue_go_i,
    input logic [KN_WB_W-1:0] issue_wb_idx_i,
    input logic               fwd_go_i,

    // Forward copies
    input  logic     [  KN_WB_W-1:0] fwd_wb_idx_i,
    input  logic     [KN_MSHR_W-1:0] fwd_mshr_idx_i,
    output logic                     fwd_busy_o,
    output logic                     fwd_valid_o,
    output kn_fill_t                 fwd_fill_o,
    input  logic                     fwd_take_i,

    // Memory write data
    output logic                 wvalid_o,
    input  logic                 wready_i,
    output logic [KN_DATA_W-1:0] wdata_o,
    output logic [KN_STRB_W-1:0] wstrb_o,

    output logic wb_freed_o
);

  localparam int unsigned WbW = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int unsigned CoolW = 2;
  localparam logic [CoolW-1:0] CoolCycles = CoolW'(3);

  typedef logic [WbW-1:0] wb_idx_t;

  typedef struct packed {
    logic [KN_DATA_W-1:0] data;
    logic [KN_STRB_W-1:0] strb;
  } wb_row_t;

  // Data entries
  logic [WB_DEPTH-1:0] wb_valid_q;
  logic [WB_DEPTH-1:0] wb_pinned_q;
  logic [WB_DEPTH-1:0] wb_wsent_q;
  logic [CoolW-1:0] wb_cool_q[WB_DEPTH];
  logic [WB_DEPTH-1:0] wb_free;
  logic [WB_DEPTH-1:0] wb_free_prev_q;

  // W beat
  logic w_fire;
  logic w_valid_q;
  logic w_spilled_q;
  wb_idx_t w_wb_q;
  wb_row_t w_spill_q;
  logic w_spill;

  // Free list
  wb_idx_t wb_alloc_idx;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      wb_free[e] = !wb_valid_q[e] && !wb_pinned_q[e] && (wb_cool_q[e] == '0);
    end
  end

  always_comb begin
    wb_alloc_idx = '0;
    for (int e = WB_DEPTH - 1; e >= 0; e--) begin
      if (wb_free[e]) begin
        wb_alloc_idx = wb_idx_t'(e);
      end
    end
  end

  assign wb_idx_o = KN_WB_W'(wb_alloc_idx);
  assign wb_free_count_o = (KN_WB_W + 1)'($countones(wb_free));

  // Data RAM and its read port
  logic fwd_inflight_q;
  logic [KN_MSHR_W-1:0] fwd_inflight_mshr_q;
  wb_idx_t fwd_inflight_wb_q;
  logic fwd_valid_q;
  wb_idx_t fwd_wb;
  wb_row_t ram_rdata;
  logic ram_re;
  wb_idx_t ram_raddr;

  assign fwd_wb = fwd_wb_idx_i[WbW-1:0];
  assign fwd_busy_o = fwd_inflight_q || fwd_valid_q;
  assign ram_re = fwd_go_i || issue_go_i;
  assign ram_raddr = fwd_go_i ? fwd_wb : issue_wb_idx_i[WbW-1:0];
  assign w_spill = fwd_go_i && w_valid_q && !w_spilled_q && !wready_i;

  kn_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH($bits(wb_row_t))
  ) u_data_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (wb_valid_i),
      .waddr_i   (wb_i.wb_idx[WbW-1:0]),
      .wdata_i   ({wb_i.data, wb_i.strb}),
      .re_i      (ram_re),
      .raddr_i   (ram_raddr),
      .rdata_o   (ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_spilled_q <= 1'b0;
      w_wb_q <= '0;
      fwd_inflight_q <= 1'b0;
      fwd_inflight_mshr_q <= '0;
      fwd_inflight_wb_q <= '0;
      fwd_valid_q <= 1'b0;
    end else begin
      if (issue_go_i) begin
        w_valid_q   <= 1'b1;
        w_spilled_q <= 1'b0;
        w_wb_q      <= issue_wb_idx_i[WbW-1:0];
      end else if (w_fire) begin
        w_valid_q   <= 1'b0;
        w_spilled_q <= 1'b0;
      end else if (w_spill) begin
        w_spilled_q <= 1'b1;
      end
      fwd_inflight_q <= fwd_go_i;
      if (fwd_go_i) begin
        fwd_inflight_mshr_q <= fwd_mshr_idx_i;
        fwd_inflight_wb_q   <= fwd_wb;
      end
      if (fwd_inflight_q) begin
        fwd_valid_q <= 1'b1;
      end else if (fwd_take_i) begin
        fwd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_spill) begin
      w_spill_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_inflight_q) begin
      fwd_fill_o.mshr <= fwd_inflight_mshr_q;
      fwd_fill_o.resp <= KN_RESP_OKAY;
      fwd_fill_o.data <= ram_rdata.data;
    end
  end

  assign fwd_valid_o = fwd_valid_q;

  // W beat from the RAM read register
  assign wvalid_o = w_valid_q;
  assign wdata_o = w_spilled_q ? w_spill_q.data : ram_rdata.data;
  assign wstrb_o = w_spilled_q ? w_spill_q.strb : ram_rdata.strb;
  assign w_fire = wvalid_o && wready_i;

  // Entry update. An entry is freed once its W is accepted and no copy is
  // pinned on it, and it is not handed out again for three cycles, so a
  // forward match made in T2 can still pin it in T4.
  wb_idx_t alloc_wb;
  logic [WB_DEPTH-1:0] unpin;
  logic [WB_DEPTH-1:0] wb_wsent_next;
  logic [WB_DEPTH-1:0] wb_pinned_next;

  assign alloc_wb = wb_alloc_idx;

  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      unpin[e] = fwd_inflight_q && fwd_inflight_wb_q == wb_idx_t'(e);
      wb_wsent_next[e] = wb_wsent_q[e] || (w_fire && w_wb_q == wb_idx_t'(e));
      wb_pinned_next[e] = (wb_pinned_q[e] && !unpin[e]) ||
          (pin_i && pin_idx_i[WbW-1:0] == wb_idx_t'(e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q     <= '0;
      wb_pinned_q    <= '0;
      wb_wsent_q     <= '0;
      wb_free_prev_q <= '1;
      for (int e = 0; e < WB_DEPTH; e++) begin
        wb_cool_q[e] <= '0;
      end
    end else begin
      wb_free_prev_q <= wb_free;
      wb_pinned_q <= wb_pinned_next;
      for (int e = 0; e < WB_DEPTH; e++) begin
        wb_wsent_q[e] <= wb_wsent_next[e];
        if (wb_cool_q[e] != '0) begin
          wb_cool_q[e] <= wb_cool_q[e] - 1'b1;
        end
        if (wb_valid_q[e] && wb_wsent_next[e] && !wb_pinned_next[e]) begin
          wb_valid_q[e] <= 1'b0;
          wb_cool_q[e]  <= CoolCycles;
        end else if (!wb_valid_q[e] && unpin[e] && !wb_pinned_next[e]) begin
          wb_cool_q[e] <= CoolCycles;
        end
        if (alloc_i && alloc_wb == wb_idx_t'(e)) begin
          wb_valid_q[e] <= 1'b1;
          wb_wsent_q[e] <= 1'b0;
        end
      end
    end
  end

  assign wb_freed_o = |(wb_free & ~wb_free_prev_q);

endmodule
