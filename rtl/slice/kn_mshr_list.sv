// Secondary lists of kn_mshr and their walk by the fill merge.
//
// The requesters of every entry are kept in order in a small RAM, written at
// allocation and at each append. When kn_data starts the fill merge we walk
// the list, one element per cycle, and keep the tail open while an op that
// may still append is in T3 or T4. A closed list waits for its bank write in
// a small FIFO, which names the entry for retirement.
module kn_mshr_list
  import kn_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = KN_MSHRS,
    localparam int unsigned CountW = KN_SEC_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag-pipe lookup result in T2, followed to T4
    input logic                 hit_t2_i,
    input logic [KN_MSHR_W-1:0] hit_idx_t2_i,
    input logic                 merging_t2_i,
    input logic                 sec_full_t2_i,

    // Tag-pipe commit in T4
    input logic                           tagpipe_mshr_alloc_t4_i,
    input kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_i,
    input logic           [KN_MSHR_W-1:0] alloc_idx_i,
    input logic                           tagpipe_mshr_append_t4_i,
    input logic           [KN_MSHR_W-1:0] tagpipe_mshr_append_idx_t4_i,
    input kn_sec_t                        tagpipe_mshr_sec_t4_i,

    // List lengths as the lookup reads them
    output logic [NUM_ENTRIES-1:0][CountW-1:0] count_o,

    // Fill merge in kn_data
    input  logic                          data_mshr_merge_start_i,
    input  logic          [KN_MSHR_W-1:0] data_mshr_merge_idx_i,
    output kn_mshr_info_t                 mshr_data_info_o,
    output logic                          mshr_data_sec_valid_o,
    output kn_sec_t                       mshr_data_sec_o,
    output logic                          mshr_data_sec_last_o,
    input  logic                          data_mshr_sec_pop_i,
    input  logic                          data_mshr_merge_done_i,

    // Oldest closed list, whose bank write the merge done reports
    output logic [KN_MSHR_W-1:0] done_idx_o,
    output logic                 done_no_alloc_o
);

  localparam int unsigned EntryW = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam int unsigned SlotW = KN_SEC_W;
  localparam int unsigned ListDepth = NUM_ENTRIES * KN_SEC_MAX;
  localparam int unsigned ListAddrW = EntryW + SlotW;

  typedef logic [EntryW-1:0] entry_idx_t;

  entry_idx_t alloc_idx;
  entry_idx_t append_idx;
  entry_idx_t merge_start_idx;

  assign alloc_idx = alloc_idx_i[EntryW-1:0];
  assign append_idx = tagpipe_mshr_append_idx_t4_i[EntryW-1:0];
  assign merge_start_idx = data_mshr_merge_idx_i[EntryW-1:0];

  // List lengths. A free entry keeps its old length, which its next
  // allocation replaces.
  logic [CountW-1:0] count_q[NUM_ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i)) begin
          count_q[i] <= CountW'(1);
        end else if (tagpipe_mshr_append_t4_i && append_idx == entry_idx_t'(i)) begin
          count_q[i] <= count_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      count_o[i] = count_q[i];
    end
  end

  // Ops that may still append: a T2 hit that saw an open, not full list is
  // followed through T3 and T4, and an allocation covers the two younger ops
  // whose T2 lookup missed it but whose T3 correction makes them append.
  typedef struct packed {
    logic       valid;
    entry_idx_t idx;
  } holder_t;

  holder_t hit_t3_q;
  holder_t hit_t4_q;
  holder_t alloc_d1_q;
  holder_t alloc_d2_q;
  holder_t hit_t2;

  assign hit_t2.valid = hit_t2_i && !merging_t2_i && !sec_full_t2_i;
  assign hit_t2.idx   = hit_idx_t2_i[EntryW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_t3_q   <= '0;
      hit_t4_q   <= '0;
      alloc_d1_q <= '0;
      alloc_d2_q <= '0;
    end else begin
      hit_t3_q   <= hit_t2;
      hit_t4_q   <= hit_t3_q;
      alloc_d1_q <= '{valid: tagpipe_mshr_alloc_t4_i, idx: alloc_idx};
      alloc_d2_q <= alloc_d1_q;
    end
  end

  // Secondary list RAM, one write per cycle (allocation or append)
  logic list_we;
  logic [ListAddrW-1:0] list_waddr;
  logic list_re;
  logic [ListAddrW-1:0] list_raddr;
  kn_sec_t list_rdata;

  assign list_we = tagpipe_mshr_alloc_t4_i || tagpipe_mshr_append_t4_i;
  assign list_waddr = tagpipe_mshr_alloc_t4_i ? {alloc_idx, SlotW'(0)} :
      {append_idx, count_q[append_idx][SlotW-1:0]};

  kn_ram_1r1w #(
      .DEPTH(ListDepth),
      .WIDTH($bits(kn_sec_t))
  ) u_list_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (list_we),
      .waddr_i   (list_waddr),
      .wdata_i   (tagpipe_mshr_sec_t4_i),
      .re_i      (list_re),
      .raddr_i   (list_raddr),
      .rdata_o   (list_rdata)
  );

  // Fill merge walk
  logic merge_active_q;
  entry_idx_t merge_idx_q;
  logic [CountW-1:0] merge_pos_q;
  logic merge_fetched_q;
  logic merge_from_bypass_q;
  kn_sec_t merge_bypass_q;
  logic merge_holder;
  logic merge_tail;
  logic [CountW-1:0] merge_count;
  logic [CountW-1:0] fetch_pos;
  logic fetch_needed;
  logic fetch_from_ram;
  logic fetch_from_append;
  logic merge_close;

  assign merge_count = count_q[merge_idx_q];
  assign merge_holder = (hit_t3_q.valid && hit_t3_q.idx == merge_idx_q) ||
      (hit_t4_q.valid && hit_t4_q.idx == merge_idx_q) ||
      (alloc_d1_q.valid && alloc_d1_q.idx == merge_idx_q) ||
      (alloc_d2_q.valid && alloc_d2_q.idx == merge_idx_q);
  assign merge_tail = (merge_pos_q + 1'b1 == merge_count);

  assign mshr_data_sec_valid_o = merge_active_q && merge_fetched_q && !(merge_tail && merge_holder);
  assign mshr_data_sec_last_o = merge_tail && !merge_holder;
  assign mshr_data_sec_o = merge_from_bypass_q ? merge_bypass_q : list_rdata;
  assign merge_close = data_mshr_sec_pop_i && mshr_data_sec_last_o;

  // The next element comes from the RAM when it was written in an earlier
  // cycle, or from the append of this very cycle, which the RAM would miss.
  always_comb begin
    fetch_pos = merge_pos_q + CountW'(data_mshr_sec_pop_i);
    fetch_needed = merge_active_q && !merge_close && (data_mshr_sec_pop_i || !merge_fetched_q);
    fetch_from_ram = fetch_needed && (fetch_pos < merge_count);
    fetch_from_append = fetch_needed && !fetch_from_ram && tagpipe_mshr_append_t4_i &&
        (append_idx == merge_idx_q);
    list_re = data_mshr_merge_start_i || fetch_from_ram;
    list_raddr = data_mshr_merge_start_i ? {merge_start_idx, SlotW'(0)} :
        {merge_idx_q, fetch_pos[SlotW-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_active_q      <= 1'b0;
      merge_idx_q         <= '0;
      merge_pos_q         <= '0;
      merge_fetched_q     <= 1'b0;
      merge_from_bypass_q <= 1'b0;
    end else if (data_mshr_merge_start_i) begin
      merge_active_q      <= 1'b1;
      merge_idx_q         <= merge_start_idx;
      merge_pos_q         <= '0;
      merge_fetched_q     <= 1'b1;
      merge_from_bypass_q <= 1'b0;
    end else if (merge_active_q) begin
      merge_pos_q <= fetch_pos;
      if (merge_close) begin
        merge_active_q  <= 1'b0;
        merge_fetched_q <= 1'b0;
      end else if (fetch_needed) begin
        merge_fetched_q     <= fetch_from_ram || fetch_from_append;
        merge_from_bypass_q <= fetch_from_append;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_from_append) begin
      merge_bypass_q <= tagpipe_mshr_sec_t4_i;
    end
  end

  // Record copy of the walked entry. The walk reads it from the cycle after
  // its start, and it holds until the next start, so a start in the cycle of
  // the previous walk's last pop does not change what that pop sees.
  // The walk reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  kn_mshr_alloc_t info_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  kn_ram_1r1w #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH($bits(kn_mshr_alloc_t))
  ) u_info_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (tagpipe_mshr_alloc_t4_i),
      .waddr_i   (alloc_idx),
      .wdata_i   (tagpipe_mshr_alloc_info_t4_i),
      .re_i      (data_mshr_merge_start_i),
      .raddr_i   (merge_start_idx),
      .rdata_o   (info_rdata)
  );

  always_comb begin
    mshr_data_info_o.line = info_rdata.line;
    mshr_data_info_o.way = info_rdata.way;
    mshr_data_info_o.no_alloc = info_rdata.no_alloc;
    mshr_data_info_o.part = info_rdata.part;
    mshr_data_info_o.count = merge_count;
    mshr_data_info_o.wr_reserved = info_rdata.wr_reserved;
    mshr_data_info_o.wr_wb_idx = info_rdata.wr_wb_idx;
    mshr_data_info_o.wr_trk_idx = info_rdata.wr_trk_idx;
  end

  // Closed lists wait here for their bank write, so the next walk can start
  // in the cycle of the closing pop. Done and error name the oldest of them,
  // with the no-allocate bit that decides how a failed fill retires.
  localparam int unsigned DoneDepth = 4;

  typedef struct packed {
    logic       no_alloc;
    entry_idx_t idx;
  } done_t;

  done_t done_push;
  done_t done_head;

  assign done_push = '{no_alloc: info_rdata.no_alloc, idx: merge_idx_q};

  kn_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(DoneDepth)
  ) u_done_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (merge_close),
      .data_i (done_push),
      // verilator lint_off PINCONNECTEMPTY
      .full_o (),
      // verilator lint_on PINCONNECTEMPTY
      .pop_i  (data_mshr_merge_done_i),
      .data_o (done_head),
      // verilator lint_off PINCONNECTEMPTY
      .empty_o(),
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign done_idx_o = KN_MSHR_W'(done_head.idx);
  assign done_no_alloc_o = done_head.no_alloc;

endmodule
