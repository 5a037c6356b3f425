// Entry states of kn_mshr, the memory request toward kn_mem and the
// fill-error invalidation toward ingress.
//
// An entry sends one request to kn_mem, a memory read or a copy from a
// write-back entry. A read that kn_mem refuses because a write to its line is
// still tracked is parked until a tracked write of that line completes, then
// offered again. The fields read by entry index come from copies of the
// record in RAM, one per read point, each read a cycle before its reader
// needs it. Retirement is picked by kn_mshr_cam, and an entry leaves the
// retire state when the registered retire port names it.
module kn_mshr_issue
  import kn_pkg::*;
  import kn_mshr_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = KN_MSHRS
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation in T4 and the entry it takes
    input logic                           tagpipe_mshr_alloc_t4_i,
    input kn_mshr_alloc_t                 tagpipe_mshr_alloc_info_t4_i,
    input logic           [KN_MSHR_W-1:0] alloc_idx_i,

    // Invalidation committed, and retirement as reported
    input logic                 tagpipe_mshr_inval_done_t4_i,
    input logic [KN_MSHR_W-1:0] tagpipe_mshr_inval_idx_t4_i,
    input logic                 retire_i,
    input logic [KN_MSHR_W-1:0] retire_idx_i,

    // Fill merge: walk start, and the bank write of the oldest closed list
    input logic                 data_mshr_merge_start_i,
    input logic [KN_MSHR_W-1:0] data_mshr_merge_idx_i,
    input logic                 data_mshr_merge_done_i,
    input logic                 data_mshr_merge_err_i,
    input logic [KN_MSHR_W-1:0] done_idx_i,
    input logic                 done_no_alloc_i,

    // Entry states as the lookup and retirement read them
    output logic [NUM_ENTRIES-1:0] merging_o,
    output logic [NUM_ENTRIES-1:0] retire_wait_o,

    // Fill-error invalidation toward ingress
    output logic        mshr_ingress_inval_valid_o,
    output kn_pipe_op_t mshr_ingress_inval_op_o,
    input  logic        ingress_mshr_inval_ready_i,

    // Memory read and forward requests toward kn_mem
    output logic         mshr_mem_req_valid_o,
    output kn_mshr_req_t mshr_mem_req_o,
    input  logic         mem_mshr_req_ready_i,
    input  logic         mem_mshr_req_blocked_i,

    // Fill accepted by kn_data, and parked reads released by kn_mshr_cam
    input logic                   mem_mshr_fill_i,
    input logic [  KN_MSHR_W-1:0] mem_mshr_fill_idx_i,
    input logic [NUM_ENTRIES-1:0] park_release_i,

    // Line of an entry, for the memory read error record, a cycle after
    // the fill that names it
    input  logic [KN_MSHR_W-1:0] mem_mshr_line_idx_i,
    output logic [KN_LINE_W-1:0] mshr_mem_line_o
);

  localparam int unsigned EntryW = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;

  typedef enum logic [3:0] {
    StFree,
    StIssue,
    StReq,
    StPark,
    StMem,
    StFilled,
    StMerge,
    StInval,
    StInvalWait,
    StRetire
  } entry_state_e;

  typedef logic [EntryW-1:0] entry_idx_t;

  entry_state_e state_q[NUM_ENTRIES];
  entry_state_e state_d[NUM_ENTRIES];

  entry_idx_t alloc_idx;
  entry_idx_t inval_done_idx;
  entry_idx_t fill_idx;
  entry_idx_t merge_start_idx;
  entry_idx_t done_idx;
  entry_idx_t retire_idx;
  logic merge_retire;
  logic merge_inval;

  assign alloc_idx = alloc_idx_i[EntryW-1:0];
  assign inval_done_idx = tagpipe_mshr_inval_idx_t4_i[EntryW-1:0];
  assign fill_idx = mem_mshr_fill_idx_i[EntryW-1:0];
  assign merge_start_idx = data_mshr_merge_idx_i[EntryW-1:0];
  assign done_idx = done_idx_i[EntryW-1:0];
  assign retire_idx = retire_idx_i[EntryW-1:0];
  assign merge_retire = data_mshr_merge_done_i && !(data_mshr_merge_err_i && !done_no_alloc_i);
  assign merge_inval = data_mshr_merge_done_i && !merge_retire;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      merging_o[i] = (state_q[i] == StMerge) || (state_q[i] == StInval) ||
          (state_q[i] == StInvalWait) || (state_q[i] == StRetire);
      retire_wait_o[i] = (state_q[i] == StRetire);
    end
  end

  // Record copies in RAM, one per read point, written at allocation
  localparam int unsigned CopyRequest = 0;
  localparam int unsigned CopyInval = 1;
  localparam int unsigned CopyMemLine = 2;
  localparam int unsigned Copies = 3;

  logic [Copies-1:0] copy_re;
  entry_idx_t [Copies-1:0] copy_raddr;
  kn_mshr_alloc_t [Copies-1:0] copy_rdata;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_record_copy
    kn_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH($bits(kn_mshr_alloc_t))
    ) u_record_ram (
        .clk_i     (clk_i),
        .pwr_down_i(1'b0),
        .we_i      (tagpipe_mshr_alloc_t4_i),
        .waddr_i   (alloc_idx),
        .wdata_i   (tagpipe_mshr_alloc_info_t4_i),
        .re_i      (copy_re[copy]),
        .raddr_i   (copy_raddr[copy]),
        .rdata_o   (copy_rdata[copy])
    );
  end

  // Request register toward kn_mem. A granted entry's request is read from
  // its record copy. A request loaded at allocation is held whole, because
  // the copy is written in that very cycle.
  logic req_valid_q;
  logic req_from_copy_q;
  entry_idx_t req_idx_q;
  kn_mshr_req_t req_alloc_q;
  kn_mshr_req_t req_out;
  entry_idx_t req_idx;
  logic req_done;
  logic req_slot_free;
  logic [NUM_ENTRIES-1:0] issue_pending;
  logic [NUM_ENTRIES-1:0] issue_grant;
  logic issue_load;
  logic alloc_load;
  entry_idx_t grant_idx;
  kn_mshr_req_t alloc_req;

  assign req_idx = req_idx_q;
  assign req_done = req_valid_q && (mem_mshr_req_ready_i || mem_mshr_req_blocked_i);
  assign req_slot_free = !req_valid_q || req_done;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      issue_pending[i] = (state_q[i] == StIssue);
    end
  end

  kn_rr_arb #(
      .N(NUM_ENTRIES)
  ) u_issue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (issue_pending),
      .gnt_o   (issue_grant),
      .accept_i(req_slot_free)
  );

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (issue_grant[i]) begin
        grant_idx |= entry_idx_t'(i);
      end
    end
  end

  // A request needs only part of the allocation record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kn_mshr_req_t request_of(kn_mshr_alloc_t record, entry_idx_t idx);
    kn_mshr_req_t request;
    request.fwd = record.fwd;
    request.idx = KN_MSHR_W'(idx);
    request.line = record.line;
    request.part = record.part;
    request.fwd_idx = record.fwd_idx;
    request.own_trk = record.wr_reserved;
    request.own_trk_idx = record.wr_trk_idx;
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_req = request_of(tagpipe_mshr_alloc_info_t4_i, alloc_idx);
  assign issue_load = req_slot_free && (issue_pending != '0);
  assign alloc_load = req_slot_free && !issue_load && tagpipe_mshr_alloc_t4_i;

  assign copy_re[CopyRequest] = issue_load;
  assign copy_raddr[CopyRequest] = grant_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_from_copy_q <= 1'b0;
      req_idx_q <= '0;
    end else if (req_slot_free) begin
      req_valid_q <= issue_load || alloc_load;
      if (issue_load) begin
        req_from_copy_q <= 1'b1;
        req_idx_q <= grant_idx;
      end else if (alloc_load) begin
        req_from_copy_q <= 1'b0;
        req_idx_q <= alloc_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_load) begin
      req_alloc_q <= alloc_req;
    end
  end

  always_comb begin
    req_out = req_from_copy_q ? request_of(copy_rdata[CopyRequest], req_idx_q) : req_alloc_q;
    req_out.idx = KN_MSHR_W'(req_idx_q);
  end
  assign mshr_mem_req_valid_o = req_valid_q;
  assign mshr_mem_req_o = req_out;

  // Fill-error invalidation register
  logic inval_valid_q;
  entry_idx_t inval_idx_q;
  logic [NUM_ENTRIES-1:0] inval_pending;
  entry_idx_t inval_pick;
  logic inval_load;
  logic [NUM_ENTRIES-1:0] inval_gnt;

  // Entries take turns, so a slow ingress cannot starve a high index
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      inval_pending[i] = (state_q[i] == StInval);
    end
  end

  assign inval_load = !inval_valid_q && (inval_pending != '0);
  assign copy_re[CopyInval] = inval_load;
  assign copy_raddr[CopyInval] = inval_pick;

  kn_rr_arb #(
      .N(NUM_ENTRIES)
  ) u_inval_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (inval_pending),
      .gnt_o   (inval_gnt),
      .accept_i(inval_load)
  );

  always_comb begin
    inval_pick = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (inval_gnt[i]) begin
        inval_pick |= entry_idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      inval_idx_q   <= '0;
    end else if (inval_load) begin
      inval_valid_q <= 1'b1;
      inval_idx_q   <= inval_pick;
    end else if (inval_valid_q && ingress_mshr_inval_ready_i) begin
      inval_valid_q <= 1'b0;
    end
  end

  always_comb begin
    mshr_ingress_inval_op_o = '0;
    mshr_ingress_inval_op_o.op = KN_OP_FILL_INVAL;
    mshr_ingress_inval_op_o.line = copy_rdata[CopyInval].line;
    mshr_ingress_inval_op_o.part = copy_rdata[CopyInval].part;
    mshr_ingress_inval_op_o.by_way = 1'b1;
    mshr_ingress_inval_op_o.way = copy_rdata[CopyInval].way;
    mshr_ingress_inval_op_o.mshr = KN_MSHR_W'(inval_idx_q);
  end

  assign mshr_ingress_inval_valid_o = inval_valid_q;

  // Entry next state
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      state_d[i] = state_q[i];

      // Request outcome
      if (req_done && req_idx == entry_idx_t'(i)) begin
        if (mem_mshr_req_ready_i) begin
          state_d[i] = StMem;
        end else begin
          state_d[i] = park_release_i[i] ? StIssue : StPark;
        end
      end
      if (issue_load && issue_grant[i]) begin
        state_d[i] = StReq;
      end
      if (state_q[i] == StPark && park_release_i[i]) begin
        state_d[i] = StIssue;
      end

      // Fill and merge
      if (mem_mshr_fill_i && fill_idx == entry_idx_t'(i)) begin
        state_d[i] = StFilled;
      end
      if (data_mshr_merge_start_i && merge_start_idx == entry_idx_t'(i)) begin
        state_d[i] = StMerge;
      end
      if (merge_inval && done_idx == entry_idx_t'(i)) begin
        state_d[i] = StInval;
      end
      if (inval_load && inval_pick == entry_idx_t'(i)) begin
        state_d[i] = StInvalWait;
      end

      // Retirement
      if ((merge_retire && done_idx == entry_idx_t'(i)) ||
          (tagpipe_mshr_inval_done_t4_i && inval_done_idx == entry_idx_t'(i))) begin
        state_d[i] = StRetire;
      end
      if (retire_i && retire_idx == entry_idx_t'(i)) begin
        state_d[i] = StFree;
      end

      // Allocation
      if (tagpipe_mshr_alloc_t4_i && alloc_idx == entry_idx_t'(i)) begin
        state_d[i] = alloc_load ? StReq : StIssue;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        state_q[i] <= StFree;
      end
    end else begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        state_q[i] <= state_d[i];
      end
    end
  end

  // Line of the R beat taken as a fill, for kn_mem's error record in the
  // next cycle
  assign copy_re[CopyMemLine] = mem_mshr_fill_i;
  assign copy_raddr[CopyMemLine] = mem_mshr_line_idx_i[EntryW-1:0];
  assign mshr_mem_line_o = copy_rdata[CopyMemLine].line;

endmodule
