// Memory-side AXI4 master: reads per MSHR, write-back data buffer,
// write tracking and read-after-evict forwarding
//
// kn_mshr hands us one request at a time. A memory read is refused (blocked)
// while any write to its line is tracked, other than the one the MSHR reserved
// for its own merged bytes, and otherwise queued for AR with ARID = MSHR index.
// A forward request copies a pinned write-back entry. R beats pass straight to
// kn_data as fills (RREADY follows its ready); a forward copy waits in a
// register and takes the fill port when no R beat is being offered.
module kn_mem
  import kn_pkg::*;
  import kn_mshr_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    parameter int unsigned WB_DEPTH = KN_WB_DEPTH,
    parameter int unsigned TRK_DEPTH = KN_MTRK_DEPTH,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag-pipe lookup in T2
    input  logic [KN_LINE_W-1:0] tagpipe_mem_line_t2_i,
    output logic                 mem_tagpipe_wb_hit_t2_o,
    output logic                 mem_tagpipe_wb_fwd_t2_o,
    output logic [  KN_WB_W-1:0] mem_tagpipe_wb_fwd_idx_t2_o,
    output logic                 mem_tagpipe_trk_hit_t2_o,
    output logic [    KN_WB_W:0] mem_tagpipe_wb_free_count_t2_o,
    output logic [  KN_MTRK_W:0] mem_tagpipe_trk_free_count_t2_o,

    // Tag-pipe commit in T4
    input  logic                             tagpipe_mem_wr_alloc_t4_i,
    input  kn_mem_wr_alloc_t                 tagpipe_mem_wr_alloc_info_t4_i,
    output logic             [  KN_WB_W-1:0] mem_tagpipe_wb_idx_t4_o,
    output logic             [KN_MTRK_W-1:0] mem_tagpipe_trk_idx_t4_o,
    input  logic                             tagpipe_mem_fwd_pin_t4_i,
    input  logic             [  KN_WB_W-1:0] tagpipe_mem_fwd_pin_idx_t4_i,

    // Wake events
    output logic                 mem_tagpipe_fill_o,
    output logic                 mem_tagpipe_wb_freed_o,
    output logic                 mem_tagpipe_trk_freed_o,
    output logic [KN_LINE_W-1:0] mem_tagpipe_trk_freed_line_o,

    // Write-back data from kn_data (victim reads, write-arounds and
    // no-allocate merges)
    input logic        data_mem_wb_valid_i,
    input kn_wb_data_t data_mem_wb_i,

    // Fills toward the fill merge
    output logic     mem_data_fill_valid_o,
    output kn_fill_t mem_data_fill_o,
    input  logic     data_mem_fill_ready_i,

    // Memory port
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [KN_MEM_ID_W-1:0] m_axi_awid_o,
    output logic [  KN_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic [            3:0] m_axi_awcache_o,
    output logic [            2:0] m_axi_awprot_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    output logic [  KN_DATA_W-1:0] m_axi_wdata_o,
    output logic [  KN_STRB_W-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    input  logic [KN_MEM_ID_W-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic [KN_MEM_ID_W-1:0] m_axi_arid_o,
    output logic [  KN_ADDR_W-1:0] m_axi_araddr_o,
    output logic [            7:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [            3:0] m_axi_arcache_o,
    output logic [            2:0] m_axi_arprot_o,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    input  logic [KN_MEM_ID_W-1:0] m_axi_rid_i,
    input  logic [  KN_DATA_W-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    // Every read is one beat; the checker looks at RLAST
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   m_axi_rlast_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Maintenance completion: tracked writes outstanding
    output logic [KN_MTRK_DEPTH-1:0] mem_maint_trk_busy_o,

    // Memory byte counters and write errors
    input  logic                csr_stat_req_i,
    input  kn_stat_req_t        csr_stat_req_info_i,
    output logic                mem_csr_stat_valid_o,
    output logic         [63:0] mem_csr_stat_data_o,
    output logic                mem_err_valid_o,
    output kn_err_t             mem_err_o,
    input  logic                err_mem_ready_i,

    // Memory read and forward requests from kn_mshr
    input  logic                         mshr_mem_req_valid_i,
    input  kn_mshr_req_t                 mshr_mem_req_i,
    output logic                         mem_mshr_req_ready_o,
    output logic                         mem_mshr_req_blocked_o,
    output logic         [KN_MSHR_W-1:0] mem_mshr_fill_idx_o,

    // Line of the MSHR named by an R beat, for the read error record. The
    // line comes back in the next cycle.
    output logic [KN_MSHR_W-1:0] mem_mshr_line_idx_o,
    input  logic [KN_LINE_W-1:0] mshr_mem_line_i
);

  typedef struct packed {
    logic [KN_MSHR_W-1:0] idx;
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
  } ar_entry_t;

  // Ready signals stay low until the cycle after reset
  logic ready_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Write side
  logic fwd_accept;
  logic fwd_valid;
  kn_fill_t fwd_fill;
  logic fwd_take;
  logic check_blocked;
  logic [KN_LINE_W-1:0] awline;
  logic [KN_PART_W-1:0] awpart;
  logic b_enable;
  logic stat_hold;
  logic b_err;
  logic [1:0] b_err_resp;
  logic trk_wb_issue;
  logic [KN_WB_W-1:0] trk_wb_issue_idx;
  logic wb_trk_fwd_busy;
  logic wb_trk_w_valid;

  kn_mem_wb #(
      .WB_DEPTH(WB_DEPTH)
  ) u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (tagpipe_mem_wr_alloc_t4_i),
      .wb_idx_o       (mem_tagpipe_wb_idx_t4_o),
      .wb_free_count_o(mem_tagpipe_wb_free_count_t2_o),
      .pin_i          (tagpipe_mem_fwd_pin_t4_i),
      .pin_idx_i      (tagpipe_mem_fwd_pin_idx_t4_i),
      .wb_valid_i     (data_mem_wb_valid_i),
      .wb_i           (data_mem_wb_i),
      .issue_go_i     (trk_wb_issue),
      .issue_wb_idx_i (trk_wb_issue_idx),
      .fwd_go_i       (fwd_accept),
      .fwd_wb_idx_i   (mshr_mem_req_i.fwd_idx),
      .fwd_mshr_idx_i (mshr_mem_req_i.idx),
      .fwd_busy_o     (wb_trk_fwd_busy),
      .fwd_valid_o    (fwd_valid),
      .fwd_fill_o     (fwd_fill),
      .fwd_take_i     (fwd_take),
      .wvalid_o       (wb_trk_w_valid),
      .wready_i       (m_axi_wready_i),
      .wdata_o        (m_axi_wdata_o),
      .wstrb_o        (m_axi_wstrb_o),
      .wb_freed_o     (mem_tagpipe_wb_freed_o)
  );

  assign m_axi_wvalid_o = wb_trk_w_valid;

  kn_mem_trk #(
      .WB_DEPTH (WB_DEPTH),
      .TRK_DEPTH(TRK_DEPTH)
  ) u_trk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_t2_i       (tagpipe_mem_line_t2_i),
      .wb_hit_t2_o     (mem_tagpipe_wb_hit_t2_o),
      .wb_fwd_t2_o     (mem_tagpipe_wb_fwd_t2_o),
      .wb_fwd_idx_t2_o (mem_tagpipe_wb_fwd_idx_t2_o),
      .trk_hit_t2_o    (mem_tagpipe_trk_hit_t2_o),
      .trk_free_count_o(mem_tagpipe_trk_free_count_t2_o),
      .alloc_i         (tagpipe_mem_wr_alloc_t4_i),
      .alloc_info_i    (tagpipe_mem_wr_alloc_info_t4_i),
      .alloc_wb_idx_i  (mem_tagpipe_wb_idx_t4_o),
      .trk_idx_o       (mem_tagpipe_trk_idx_t4_o),
      .wb_valid_i      (data_mem_wb_valid_i),
      .wb_idx_i        (data_mem_wb_i.wb_idx),
      .wb_strb_i       (data_mem_wb_i.strb),
      .check_line_i    (mshr_mem_req_i.line),
      .check_own_i     (mshr_mem_req_i.own_trk),
      .check_own_idx_i (mshr_mem_req_i.own_trk_idx),
      .check_blocked_o (check_blocked),
      .fwd_req_i       (mshr_mem_req_valid_i && mshr_mem_req_i.fwd),
      .fwd_busy_i      (wb_trk_fwd_busy),
      .fwd_go_o        (fwd_accept),
      .issue_go_o      (trk_wb_issue),
      .issue_wb_idx_o  (trk_wb_issue_idx),
      .w_valid_i       (wb_trk_w_valid),
      .wready_i        (m_axi_wready_i),
      .aw_hold_i       (stat_hold),
      .awvalid_o       (m_axi_awvalid_o),
      .awready_i       (m_axi_awready_i),
      .awid_o          (m_axi_awid_o),
      .awline_o        (awline),
      .awpart_o        (awpart),
      .bvalid_i        (m_axi_bvalid_i),
      .bready_o        (m_axi_bready_o),
      .bid_i           (m_axi_bid_i),
      .bresp_i         (m_axi_bresp_i),
      .b_enable_i      (b_enable),
      .trk_freed_o     (mem_tagpipe_trk_freed_o),
      .trk_freed_line_o(mem_tagpipe_trk_freed_line_o),
      .b_err_o         (b_err),
      .b_err_resp_o    (b_err_resp),
      .trk_busy_o      (mem_maint_trk_busy_o)
  );

  assign m_axi_awaddr_o  = {awline, KN_OFFS_W'(0)};
  assign m_axi_awlen_o   = 8'd0;
  assign m_axi_awsize_o  = 3'd6;
  assign m_axi_awburst_o = KN_BURST_INCR;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_wlast_o   = 1'b1;

  // Read requests
  logic read_req;
  logic ar_full;
  logic ar_empty;
  ar_entry_t ar_head;

  assign read_req = mshr_mem_req_valid_i && !mshr_mem_req_i.fwd;
  assign mem_mshr_req_blocked_o = read_req && check_blocked;
  assign mem_mshr_req_ready_o = (read_req && !check_blocked && !ar_full) || fwd_accept;

  kn_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_req && !check_blocked && !ar_full),
      .data_i ({mshr_mem_req_i.idx, mshr_mem_req_i.line, mshr_mem_req_i.part}),
      .full_o (ar_full),
      .pop_i  (m_axi_arvalid_o && m_axi_arready_i),
      .data_o (ar_head),
      .empty_o(ar_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A waiting status read holds back a new AR; one already shown stays
  logic ar_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_shown_q <= 1'b0;
    end else begin
      ar_shown_q <= m_axi_arvalid_o && !m_axi_arready_i;
    end
  end

  assign m_axi_arvalid_o = !ar_empty && (!stat_hold || ar_shown_q);
  assign m_axi_arid_o = KN_MEM_ID_W'(ar_head.idx);
  assign m_axi_araddr_o = {ar_head.line, KN_OFFS_W'(0)};
  assign m_axi_arlen_o = 8'd0;
  assign m_axi_arsize_o = 3'd6;
  assign m_axi_arburst_o = KN_BURST_INCR;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;

  // Fill port. A source that was offered and not taken keeps the port, so the
  // fill does not change under kn_data.
  logic rd_err_room;
  logic r_offer;
  logic fill_from_fwd;
  logic fill_fire;
  logic fill_held_q;
  logic fill_held_fwd_q;

  assign r_offer = ready_en_q && m_axi_rvalid_i && rd_err_room;
  assign fill_from_fwd = fill_held_q ? fill_held_fwd_q : fwd_valid;
  assign mem_data_fill_valid_o = fill_from_fwd ? fwd_valid : r_offer;
  assign mem_data_fill_o = fill_from_fwd ? fwd_fill : '{
          mshr: KN_MSHR_W'(m_axi_rid_i),
          resp: kn_resp_e'(m_axi_rresp_i),
          data: m_axi_rdata_i
      };
  assign m_axi_rready_o = ready_en_q && data_mem_fill_ready_i && !fill_from_fwd && rd_err_room;
  assign fill_fire = mem_data_fill_valid_o && data_mem_fill_ready_i;
  assign fwd_take = fill_fire && fill_from_fwd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_held_q     <= 1'b0;
      fill_held_fwd_q <= 1'b0;
    end else begin
      fill_held_q     <= mem_data_fill_valid_o && !data_mem_fill_ready_i;
      fill_held_fwd_q <= fill_from_fwd;
    end
  end

  assign mem_tagpipe_fill_o  = fill_fire;
  assign mem_mshr_fill_idx_o = mem_data_fill_o.mshr;
  assign mem_mshr_line_idx_o = KN_MSHR_W'(m_axi_rid_i);

  // Error records, one queue per channel so that both can report in a cycle.
  // A read error is queued in the cycle after its R beat, when kn_mshr
  // returns the line, and a write error in the cycle after its B, when
  // kn_mem_trk reads the line from its RAM copy. A beat is taken only while
  // its queue has room for it behind the error still on its way.
  localparam int unsigned ErrDepth = 2;
  localparam int unsigned ErrCountW = $clog2(ErrDepth + 1);

  logic r_err;
  logic r_err_q;
  kn_resp_e r_err_resp_q;
  logic [ErrCountW-1:0] rd_err_count;
  logic rd_err_empty;
  logic [ErrCountW-1:0] wr_err_count;
  logic wr_err_empty;
  kn_err_t rd_err_in;
  kn_err_t wr_err_in;
  kn_err_t rd_err_head;
  kn_err_t wr_err_head;
  logic err_from_rd;
  logic err_held_q;
  logic err_held_rd_q;

  assign r_err = m_axi_rvalid_i && m_axi_rready_o && (m_axi_rresp_i != KN_RESP_OKAY);
  assign rd_err_room = (32'(rd_err_count) + 32'(r_err_q)) < ErrDepth;
  assign b_enable = ready_en_q && ((32'(wr_err_count) + 32'(b_err)) < ErrDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_err_q <= 1'b0;
      r_err_resp_q <= KN_RESP_OKAY;
    end else begin
      r_err_q <= r_err;
      if (r_err) begin
        r_err_resp_q <= kn_resp_e'(m_axi_rresp_i);
      end
    end
  end

  always_comb begin
    rd_err_in = '0;
    rd_err_in.kind = KN_ERR_MEM_RD;
    rd_err_in.set = KN_SET_W_MAX'(mshr_mem_line_i[SET_W-1:0]);
    rd_err_in.line = mshr_mem_line_i;
    rd_err_in.resp = r_err_resp_q;
    wr_err_in = '0;
    wr_err_in.kind = KN_ERR_MEM_WR;
    wr_err_in.set = KN_SET_W_MAX'(mem_tagpipe_trk_freed_line_o[SET_W-1:0]);
    wr_err_in.line = mem_tagpipe_trk_freed_line_o;
    wr_err_in.resp = kn_resp_e'(b_err_resp);
  end

  kn_fifo #(
      .WIDTH($bits(kn_err_t)),
      .DEPTH(ErrDepth)
  ) u_rd_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_err_q),
      .data_i (rd_err_in),
      // verilator lint_off PINCONNECTEMPTY
      .full_o (),
      // verilator lint_on PINCONNECTEMPTY
      .pop_i  (err_from_rd && err_mem_ready_i && !rd_err_empty),
      .data_o (rd_err_head),
      .empty_o(rd_err_empty),
      .count_o(rd_err_count)
  );

  kn_fifo #(
      .WIDTH($bits(kn_err_t)),
      .DEPTH(ErrDepth)
  ) u_wr_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_err),
      .data_i (wr_err_in),
      // verilator lint_off PINCONNECTEMPTY
      .full_o (),
      // verilator lint_on PINCONNECTEMPTY
      .pop_i  (!err_from_rd && err_mem_ready_i && !wr_err_empty),
      .data_o (wr_err_head),
      .empty_o(wr_err_empty),
      .count_o(wr_err_count)
  );

  assign err_from_rd = err_held_q ? err_held_rd_q : !rd_err_empty;
  assign mem_err_valid_o = err_from_rd ? !rd_err_empty : !wr_err_empty;
  assign mem_err_o = err_from_rd ? rd_err_head : wr_err_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_held_q    <= 1'b0;
      err_held_rd_q <= 1'b0;
    end else begin
      err_held_q    <= mem_err_valid_o && !err_mem_ready_i;
      err_held_rd_q <= err_from_rd;
    end
  end

  // Byte counters
  kn_mem_stat u_stat (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rd_count_i         (m_axi_arvalid_o && m_axi_arready_i),
      .rd_part_i          (ar_head.part),
      .wr_count_i         (m_axi_awvalid_o && m_axi_awready_i),
      .wr_part_i          (awpart),
      .stat_hold_o        (stat_hold),
      .csr_stat_req_i     (csr_stat_req_i),
      .csr_stat_req_info_i(csr_stat_req_info_i),
      .stat_valid_o       (mem_csr_stat_valid_o),
      .stat_data_o        (mem_csr_stat_data_o)
  );

endmodule
