// Slice ingress: request-network destination buffers, pick, write-data
// buffer and bandwidth regulators.
// One operation is picked per cycle from the registered FIFO heads. Ready
// replays go first, then fill-error invalidations, then maintenance and ECC
// corrections within their share of slots, then the read, write and stash
// queues in turn, each round-robin over its ports. An invalidation that has
// waited two cycles overtakes the replays and any empty slot.
module kn_ingress
  import kn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = KN_NUM_PORTS,
    parameter int unsigned NUM_CORE_PORTS = KN_NUM_CORE_PORTS
) (
    input logic clk_i,
    input logic rst_ni,

    // Request network, one lane of each kind per source port
    input  logic        [NUM_PORTS-1:0] dist_ingress_rd_valid_i,
    input  kn_req_hdr_t [NUM_PORTS-1:0] dist_ingress_rd_hdr_i,
    input  logic        [NUM_PORTS-1:0] dist_ingress_wr_valid_i,
    input  kn_req_hdr_t [NUM_PORTS-1:0] dist_ingress_wr_hdr_i,
    input  kn_wdata_t   [NUM_PORTS-1:0] dist_ingress_wr_data_i,
    output logic        [NUM_PORTS-1:0] ingress_dist_rd_credit_o,
    output logic        [NUM_PORTS-1:0] ingress_dist_wr_credit_o,
    output logic        [NUM_PORTS-1:0] ingress_dist_wdata_credit_o,

    // Tag pipe
    input  logic                        tagpipe_ingress_init_done_i,
    input  logic                        tagpipe_ingress_admit_i,
    input  logic                        tagpipe_ingress_replay_valid_i,
    input  kn_pipe_op_t                 tagpipe_ingress_replay_op_i,
    output logic                        ingress_tagpipe_replay_pop_o,
    output logic                        ingress_tagpipe_valid_o,
    output kn_pipe_op_t                 ingress_tagpipe_op_o,
    input  logic                        tagpipe_ingress_wdb_free_i,
    input  logic        [ KN_WDB_W-1:0] tagpipe_ingress_wdb_free_idx_i,
    input  logic                        tagpipe_ingress_miss_alloc_i,
    input  logic        [KN_PART_W-1:0] tagpipe_ingress_miss_part_i,

    // Fill-error invalidations
    input  logic        mshr_ingress_inval_valid_i,
    input  kn_pipe_op_t mshr_ingress_inval_op_i,
    output logic        ingress_mshr_inval_ready_o,

    // Maintenance and scrub operations
    input  logic        maint_ingress_valid_i,
    input  kn_pipe_op_t maint_ingress_op_i,
    output logic        ingress_maint_ready_o,

    // ECC-correction requests and fill starvation guard
    input  logic                    data_ingress_fix_valid_i,
    input  logic [KN_SET_W_MAX-1:0] data_ingress_fix_set_i,
    input  logic [    KN_WAY_W-1:0] data_ingress_fix_way_i,
    output logic                    ingress_data_fix_ready_o,
    input  logic                    data_ingress_bubble_req_i,

    // Write-data buffer read port and release
    input  logic                     data_ingress_wdb_rd_i,
    input  logic      [KN_WDB_W-1:0] data_ingress_wdb_rd_idx_i,
    output kn_wdata_t                ingress_data_wdb_rd_data_o,
    input  logic                     data_ingress_wdb_free_i,
    input  logic      [KN_WDB_W-1:0] data_ingress_wdb_free_idx_i,

    // Configuration; ingress reads the regulator fields and the maintenance
    // share only
    input logic                          csr_part_wr_i,
    input logic                          csr_part_wr_reg_i,
    input logic          [KN_PART_W-1:0] csr_part_wr_idx_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_part_cfg_t                  csr_part_wr_cfg_i,
    input kn_slice_cfg_t                 csr_slice_cfg_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumIoPorts = NUM_PORTS - NUM_CORE_PORTS;
  localparam int unsigned ShareWindow = 16;
  // Cycles a fill-error invalidation may wait behind replays and empty slots
  localparam int unsigned InvalWaitMax = 2;
  localparam int unsigned InvalWaitW = $clog2(InvalWaitMax + 1);

  typedef enum logic [1:0] {
    QueueRead  = 2'd0,
    QueueWrite = 2'd1,
    QueueStash = 2'd2
  } queue_e;

  // ---------------------------------------------------------------------------
  // Port buffers

  logic [NUM_PORTS-1:0] rd_head_valid;
  kn_req_hdr_t [NUM_PORTS-1:0] rd_head;
  logic [NUM_PORTS-1:0] rd_pop;
  logic [NUM_PORTS-1:0] wr_head_valid;
  kn_req_hdr_t [NUM_PORTS-1:0] wr_head;
  kn_wdata_t [NUM_PORTS-1:0] wr_data;
  logic [NUM_PORTS-1:0] wr_pop;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    kn_ingress_port u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rd_valid_i     (dist_ingress_rd_valid_i[p]),
        .rd_hdr_i       (dist_ingress_rd_hdr_i[p]),
        .wr_valid_i     (dist_ingress_wr_valid_i[p]),
        .wr_hdr_i       (dist_ingress_wr_hdr_i[p]),
        .wr_data_i      (dist_ingress_wr_data_i[p]),
        .rd_credit_o    (ingress_dist_rd_credit_o[p]),
        .wr_credit_o    (ingress_dist_wr_credit_o[p]),
        .wdata_credit_o (ingress_dist_wdata_credit_o[p]),
        .rd_head_valid_o(rd_head_valid[p]),
        .rd_head_o      (rd_head[p]),
        .rd_pop_i       (rd_pop[p]),
        .wr_head_valid_o(wr_head_valid[p]),
        .wr_head_o      (wr_head[p]),
        .wr_data_o      (wr_data[p]),
        .wr_pop_i       (wr_pop[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Regulators and write-data buffer

  logic [KN_PARTS-1:0] part_blocked;
  logic wdb_avail;
  logic [KN_WDB_W-1:0] wdb_alloc_idx;
  logic wdb_alloc;
  kn_wdata_t wdb_alloc_data;
  logic regulator_cfg_wr;

  // Only a write of the regulator field reconfigures and refills the bucket
  assign regulator_cfg_wr = csr_part_wr_i && csr_part_wr_reg_i;

  kn_regulator u_regulator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_wr_i   (regulator_cfg_wr),
      .cfg_idx_i  (csr_part_wr_idx_i),
      .cfg_en_i   (csr_part_wr_cfg_i.reg_en),
      .cfg_rate_i (csr_part_wr_cfg_i.rate),
      .cfg_burst_i(csr_part_wr_cfg_i.burst),
      .take_i     (tagpipe_ingress_miss_alloc_i),
      .take_part_i(tagpipe_ingress_miss_part_i),
      .blocked_o  (part_blocked)
  );

  kn_wdb u_wdb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .avail_o     (wdb_avail),
      .alloc_idx_o (wdb_alloc_idx),
      .alloc_i     (wdb_alloc),
      .alloc_data_i(wdb_alloc_data),
      .free_a_i    (tagpipe_ingress_wdb_free_i),
      .free_a_idx_i(tagpipe_ingress_wdb_free_idx_i),
      .free_b_i    (data_ingress_wdb_free_i),
      .free_b_idx_i(data_ingress_wdb_free_idx_i),
      .rd_i        (data_ingress_wdb_rd_i),
      .rd_idx_i    (data_ingress_wdb_rd_idx_i),
      .rd_data_o   (ingress_data_wdb_rd_data_o)
  );

  // ---------------------------------------------------------------------------
  // Pick

  // The choice below never looks at the empty-slot request of kn_data or at
  // the init and admission flags of the tag pipe, which all arrive late in
  // the cycle. They only cancel the pick (valid, pops, pointers and ages), so
  // the operation bus does not wait for them.
  logic slot_open;
  logic port_ok;
  logic sel_replay;
  logic sel_inval;
  logic sel_internal;
  logic sel_port;
  logic pick_replay;
  logic pick_inval;
  logic pick_internal;
  logic pick_port;
  logic [NUM_PORTS-1:0] rd_req;
  logic [NUM_PORTS-1:0] wr_req;
  logic [2:0] queue_req;

  assign slot_open = !data_ingress_bubble_req_i;
  assign port_ok   = tagpipe_ingress_init_done_i && tagpipe_ingress_admit_i;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rd_req[p] = rd_head_valid[p] && !part_blocked[rd_head[p].part];
      wr_req[p] = wdb_avail && wr_head_valid[p] && !part_blocked[wr_head[p].part];
    end
  end

  // Fill-error invalidation bound. An invalidation that has waited
  // InvalWaitMax cycles goes ahead of ready replays and takes an empty
  // slot too, because the MSHR retirement bound counts on it. It reaches no
  // bank, so the slot stays empty for the fills.
  logic [InvalWaitW-1:0] inval_wait_q;
  logic inval_overdue;

  assign inval_overdue = inval_wait_q == InvalWaitW'(InvalWaitMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_wait_q <= '0;
    end else if (mshr_ingress_inval_valid_i && !pick_inval) begin
      inval_wait_q <= inval_wait_q + 1'b1;
    end else begin
      inval_wait_q <= '0;
    end
  end

  assign sel_inval = mshr_ingress_inval_valid_i
      && (inval_overdue || !tagpipe_ingress_replay_valid_i);
  assign sel_replay = tagpipe_ingress_replay_valid_i && !sel_inval;

  // Internal sources
  logic [ShareWindow-2:0] share_history_q;
  logic [$clog2(ShareWindow):0] share_used;
  logic share_ok;
  logic [1:0] internal_req;
  logic [1:0] internal_gnt;

  always_comb begin
    share_used = '0;
    for (int unsigned i = 0; i < ShareWindow - 1; i++) begin
      share_used = share_used + ($clog2(ShareWindow) + 1)'(share_history_q[i]);
    end
  end

  // The share holds whether or not a port request waits, so a walk or a
  // scrub pass takes the same time on an idle slice as on a busy one
  assign share_ok = share_used < ($clog2(ShareWindow) + 1)'(csr_slice_cfg_i.maint_share);
  assign internal_req = {data_ingress_fix_valid_i, maint_ingress_valid_i}
      & {2{share_ok && !tagpipe_ingress_replay_valid_i && !mshr_ingress_inval_valid_i}};
  assign sel_internal = |internal_req;

  kn_rr_arb #(
      .N(2)
  ) u_internal_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (internal_req),
      .gnt_o   (internal_gnt),
      .accept_i(pick_internal)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_history_q <= '0;
    end else begin
      share_history_q <= {share_history_q[ShareWindow-3:0], pick_internal};
    end
  end

  // Port queues
  logic [NUM_PORTS-1:0] rd_gnt;
  logic [NUM_PORTS-1:0] wr_gnt;
  logic [NUM_PORTS-1:0] rd_sel;
  logic [NUM_PORTS-1:0] wr_sel;
  logic [2:0] queue_gnt;
  logic [NUM_CORE_PORTS-1:0] core_gnt;

  assign sel_port = !tagpipe_ingress_replay_valid_i && !mshr_ingress_inval_valid_i && !sel_internal
      && (queue_req != '0);

  kn_rr_arb #(
      .N(NUM_PORTS)
  ) u_read_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rd_req),
      .gnt_o   (rd_gnt),
      .accept_i(pick_port && queue_gnt[QueueRead])
  );

  kn_rr_arb #(
      .N(NUM_CORE_PORTS)
  ) u_write_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (wr_req[NUM_CORE_PORTS-1:0]),
      .gnt_o   (core_gnt),
      .accept_i(pick_port && queue_gnt[QueueWrite])
  );

  if (NumIoPorts > 0) begin : g_stash
    logic [NumIoPorts-1:0] io_gnt;

    kn_rr_arb #(
        .N(NumIoPorts)
    ) u_stash_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (wr_req[NUM_PORTS-1:NUM_CORE_PORTS]),
        .gnt_o   (io_gnt),
        .accept_i(pick_port && queue_gnt[QueueStash])
    );

    assign queue_req[QueueStash] = |wr_req[NUM_PORTS-1:NUM_CORE_PORTS];
    assign wr_gnt = {
      io_gnt & {NumIoPorts{queue_gnt[QueueStash]}},
      core_gnt & {NUM_CORE_PORTS{queue_gnt[QueueWrite]}}
    };
  end else begin : g_no_stash
    assign queue_req[QueueStash] = 1'b0;
    assign wr_gnt = core_gnt & {NUM_CORE_PORTS{queue_gnt[QueueWrite]}};
  end

  assign queue_req[QueueRead]  = |rd_req;
  assign queue_req[QueueWrite] = |wr_req[NUM_CORE_PORTS-1:0];

  kn_rr_arb #(
      .N(3)
  ) u_queue_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (queue_req),
      .gnt_o   (queue_gnt),
      .accept_i(pick_port)
  );

  assign rd_sel = rd_gnt & {NUM_PORTS{sel_port && queue_gnt[QueueRead]}};
  assign wr_sel = wr_gnt & {NUM_PORTS{sel_port}};

  // Picks that take the slot
  assign pick_replay = sel_replay && slot_open;
  assign pick_inval = sel_inval && (slot_open || inval_overdue);
  assign pick_internal = sel_internal && port_ok && slot_open;
  assign pick_port = sel_port && port_ok && slot_open;
  assign rd_pop = rd_sel & {NUM_PORTS{port_ok && slot_open}};
  assign wr_pop = wr_sel & {NUM_PORTS{port_ok && slot_open}};

  // ---------------------------------------------------------------------------
  // Picked operation

  logic [KN_AGE_W-1:0] age_q;
  logic new_op;
  kn_req_hdr_t port_hdr;
  logic [KN_PORT_W-1:0] port_idx;
  logic port_write;

  always_comb begin
    port_hdr = '0;
    port_idx = '0;
    wdb_alloc_data = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rd_sel[p]) begin
        port_hdr = rd_head[p];
        port_idx = KN_PORT_W'(p);
      end
      if (wr_sel[p]) begin
        port_hdr = wr_head[p];
        port_idx = KN_PORT_W'(p);
        wdb_alloc_data = wr_data[p];
      end
    end
  end

  assign port_write = |wr_sel;
  assign wdb_alloc  = |wr_pop;

  always_comb begin
    ingress_tagpipe_op_o = '0;
    if (sel_replay) begin
      ingress_tagpipe_op_o = tagpipe_ingress_replay_op_i;
    end else if (sel_inval) begin
      ingress_tagpipe_op_o = mshr_ingress_inval_op_i;
      ingress_tagpipe_op_o.age = age_q;
      ingress_tagpipe_op_o.replayed = 1'b0;
    end else if (sel_internal && internal_gnt[0]) begin
      ingress_tagpipe_op_o = maint_ingress_op_i;
      ingress_tagpipe_op_o.age = age_q;
      ingress_tagpipe_op_o.replayed = 1'b0;
    end else if (sel_internal) begin
      ingress_tagpipe_op_o.op = KN_OP_ECC_FIX;
      ingress_tagpipe_op_o.line = KN_LINE_W'(data_ingress_fix_set_i);
      ingress_tagpipe_op_o.by_way = 1'b1;
      ingress_tagpipe_op_o.way = data_ingress_fix_way_i;
      ingress_tagpipe_op_o.age = age_q;
    end else if (sel_port) begin
      unique case (port_hdr.kind)
        KN_REQ_WRITE: ingress_tagpipe_op_o.op = KN_OP_WRITE;
        KN_REQ_ATOMIC: ingress_tagpipe_op_o.op = KN_OP_ATOMIC;
        default: ingress_tagpipe_op_o.op = KN_OP_READ;
      endcase
      ingress_tagpipe_op_o.port = port_idx;
      ingress_tagpipe_op_o.io_port = (32'(port_idx) >= NUM_CORE_PORTS);
      ingress_tagpipe_op_o.axi_id = port_hdr.axi_id;
      ingress_tagpipe_op_o.tag = port_hdr.tag;
      ingress_tagpipe_op_o.line = port_hdr.line;
      ingress_tagpipe_op_o.part = port_hdr.part;
      ingress_tagpipe_op_o.hint = port_hdr.hint;
      ingress_tagpipe_op_o.stash = port_hdr.stash && (32'(port_idx) >= NUM_CORE_PORTS);
      ingress_tagpipe_op_o.excl = port_hdr.excl;
      ingress_tagpipe_op_o.full_line = (port_hdr.kind == KN_REQ_WRITE) && (&wdb_alloc_data.strb);
      ingress_tagpipe_op_o.wdb_idx = port_write ? wdb_alloc_idx : '0;
      ingress_tagpipe_op_o.amo = port_hdr.amo;
      ingress_tagpipe_op_o.age = age_q;
    end
  end

  assign ingress_tagpipe_valid_o = pick_replay || pick_inval || pick_internal || pick_port;
  assign ingress_tagpipe_replay_pop_o = pick_replay;
  assign ingress_mshr_inval_ready_o = pick_inval;
  assign ingress_maint_ready_o = pick_internal && internal_gnt[0];
  assign ingress_data_fix_ready_o = pick_internal && internal_gnt[1];

  // Every new operation takes the next age; a replay keeps its own
  assign new_op = pick_inval || pick_internal || pick_port;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (new_op) begin
      age_q <= age_q + 1'b1;
    end
  end

endmodule
