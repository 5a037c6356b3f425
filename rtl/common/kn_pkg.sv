// Knighton-LLC shared widths, op codes and inter-unit records
package kn_pkg;

  // Address and data
  localparam int unsigned KN_ADDR_W = 48;
  localparam int unsigned KN_OFFS_W = 6;
  localparam int unsigned KN_LINE_W = KN_ADDR_W - KN_OFFS_W;
  localparam int unsigned KN_DATA_W = 512;
  localparam int unsigned KN_STRB_W = KN_DATA_W / 8;
  localparam int unsigned KN_GRAN_W = 64;
  localparam int unsigned KN_GRANS = KN_DATA_W / KN_GRAN_W;
  localparam int unsigned KN_GRAN_CHK_W = 8;
  localparam int unsigned KN_ROW_W = KN_DATA_W + KN_GRANS * KN_GRAN_CHK_W;
  localparam int unsigned KN_BEATS_MAX = 4;

  // AXI
  localparam int unsigned KN_ID_W = 8;
  localparam int unsigned KN_USER_W = 16;
  localparam int unsigned KN_BUSER_W = 64;
  localparam int unsigned KN_MEM_ID_W = 6;

  // Sizes at the full configuration; the layout build overrides the
  // module parameters NUM_PORTS, NUM_CORE_PORTS, NUM_SLICES and NUM_SETS
  localparam int unsigned KN_NUM_PORTS = 10;
  localparam int unsigned KN_NUM_CORE_PORTS = 8;
  localparam int unsigned KN_NUM_SLICES = 16;
  localparam int unsigned KN_NUM_SETS = 2048;
  localparam int unsigned KN_MAX_PORTS = 16;
  localparam int unsigned KN_MAX_SLICES = 16;
  localparam int unsigned KN_PORT_W = $clog2(KN_MAX_PORTS);
  localparam int unsigned KN_SLICE_W = $clog2(KN_MAX_SLICES);
  localparam int unsigned KN_SET_W_MAX = $clog2(KN_NUM_SETS);

  // Ways and replacement
  localparam int unsigned KN_WAYS = 16;
  localparam int unsigned KN_WAY_W = $clog2(KN_WAYS);
  localparam int unsigned KN_RRPV_W = 2;
  localparam int unsigned KN_BANKS = 4;
  localparam int unsigned KN_BANK_W = $clog2(KN_BANKS);

  // Partitions
  localparam int unsigned KN_PARTS = 64;
  localparam int unsigned KN_PART_W = $clog2(KN_PARTS);
  localparam int unsigned KN_QUOTA_W = 16;
  localparam int unsigned KN_RATE_W = 12;
  localparam int unsigned KN_BURST_W = 12;

  // Port-side tables
  localparam int unsigned KN_ROB_DEPTH = 128;
  localparam int unsigned KN_ROB_W = $clog2(KN_ROB_DEPTH);
  localparam int unsigned KN_WTRK_DEPTH = 64;
  localparam int unsigned KN_WTRK_W = $clog2(KN_WTRK_DEPTH);
  localparam int unsigned KN_RSP_TAG_W = KN_ROB_W;

  // Network buffers
  localparam int unsigned KN_REQ_FIFO_DEPTH = 4;
  localparam int unsigned KN_WDATA_BUF_DEPTH = 2;
  localparam int unsigned KN_RSP_BUF_DEPTH = 4;

  // Slice tables
  localparam int unsigned KN_MSHRS = 64;
  localparam int unsigned KN_MSHR_W = $clog2(KN_MSHRS);
  localparam int unsigned KN_SEC_MAX = 8;
  localparam int unsigned KN_SEC_W = $clog2(KN_SEC_MAX);
  localparam int unsigned KN_WDB_DEPTH = 32;
  localparam int unsigned KN_WDB_W = $clog2(KN_WDB_DEPTH);
  localparam int unsigned KN_WB_DEPTH = 32;
  localparam int unsigned KN_WB_W = $clog2(KN_WB_DEPTH);
  localparam int unsigned KN_MTRK_DEPTH = 64;
  localparam int unsigned KN_MTRK_W = $clog2(KN_MTRK_DEPTH);
  localparam int unsigned KN_REPLAY_DEPTH = 8;
  localparam int unsigned KN_REPLAY_W = $clog2(KN_REPLAY_DEPTH);
  localparam int unsigned KN_EXCL_MONS = 64;
  localparam int unsigned KN_RSP_FIFO_DEPTH = 8;
  localparam int unsigned KN_PIPE_STAGES = 5;
  localparam int unsigned KN_AGE_W = 12;

  // Fill starvation guard: cycles a fill write waits before it asks for an
  // empty pick slot
  localparam int unsigned KN_FILL_STARVE_CYCLES = 16;

  // AXI encodings
  typedef enum logic [1:0] {
    KN_BURST_FIXED = 2'b00,
    KN_BURST_INCR  = 2'b01,
    KN_BURST_WRAP  = 2'b10
  } kn_burst_e;

  typedef enum logic [1:0] {
    KN_RESP_OKAY   = 2'b00,
    KN_RESP_EXOKAY = 2'b01,
    KN_RESP_SLVERR = 2'b10,
    KN_RESP_DECERR = 2'b11
  } kn_resp_e;

  // AxUSER fields
  localparam int unsigned KN_USER_PART_LSB = 0;
  localparam int unsigned KN_USER_HINT_LSB = 6;
  localparam int unsigned KN_USER_STASH_BIT = 8;
  localparam int unsigned KN_USER_AMO_LSB = 9;
  localparam int unsigned KN_AMO_OP_W = 4;

  typedef enum logic [1:0] {
    KN_HINT_NORMAL   = 2'd0,
    KN_HINT_RETAIN   = 2'd1,
    KN_HINT_STREAM   = 2'd2,
    KN_HINT_NO_ALLOC = 2'd3
  } kn_hint_e;

  typedef enum logic [KN_AMO_OP_W-1:0] {
    KN_AMO_NONE = 4'd0,
    KN_AMO_ADD  = 4'd1,
    KN_AMO_SWAP = 4'd2,
    KN_AMO_CAS  = 4'd3,
    KN_AMO_SMIN = 4'd4,
    KN_AMO_SMAX = 4'd5,
    KN_AMO_UMIN = 4'd6,
    KN_AMO_UMAX = 4'd7,
    KN_AMO_AND  = 4'd8,
    KN_AMO_OR   = 4'd9,
    KN_AMO_XOR  = 4'd10
  } kn_amo_op_e;

  // Atomic operation as carried to the slice. The operand (and for CAS the
  // compare and swap values) travel in the data lane at the byte lanes
  // starting at offset.
  typedef struct packed {
    kn_amo_op_e           op;
    logic                 dw;
    logic [KN_OFFS_W-1:0] offset;
  } kn_amo_t;

  // Request network: dist to slice
  typedef enum logic [1:0] {
    KN_REQ_READ   = 2'd0,
    KN_REQ_WRITE  = 2'd1,
    KN_REQ_ATOMIC = 2'd2
  } kn_req_kind_e;

  // One line request. tag is the ROB slot of a read or the write-response
  // tracker index of a write (low KN_WTRK_W bits). The source port is the
  // lane the header arrives on.
  typedef struct packed {
    kn_req_kind_e            kind;
    logic [KN_LINE_W-1:0]    line;
    logic [KN_PART_W-1:0]    part;
    kn_hint_e                hint;
    logic                    stash;
    logic                    excl;
    logic [KN_ID_W-1:0]      axi_id;
    logic [KN_RSP_TAG_W-1:0] tag;
    kn_amo_t                 amo;
  } kn_req_hdr_t;

  // Data lane of a write, atomic or stash
  typedef struct packed {
    logic [KN_DATA_W-1:0] data;
    logic [KN_STRB_W-1:0] strb;
  } kn_wdata_t;

  // Response network: slice to dist
  typedef struct packed {
    logic [KN_PORT_W-1:0] port;
    logic [KN_ROB_W-1:0]  slot;
    kn_resp_e             resp;
    logic [KN_DATA_W-1:0] data;
  } kn_rsp_data_t;

  typedef struct packed {
    logic [KN_PORT_W-1:0]  port;
    logic [KN_WTRK_W-1:0]  idx;
    kn_resp_e              resp;
    logic [KN_BUSER_W-1:0] amo_data;
  } kn_rsp_ack_t;

  // Tag-pipeline operations
  typedef enum logic [3:0] {
    KN_OP_NOP         = 4'd0,
    KN_OP_READ        = 4'd1,
    KN_OP_WRITE       = 4'd2,
    KN_OP_ATOMIC      = 4'd3,
    KN_OP_CLEAN       = 4'd4,
    KN_OP_INVAL       = 4'd5,
    KN_OP_CLEAN_INVAL = 4'd6,
    KN_OP_SCRUB       = 4'd7,
    KN_OP_ECC_FIX     = 4'd8,
    KN_OP_FILL_INVAL  = 4'd9
  } kn_op_e;

  // An operation as it flows from ingress through T1 to T5 and the replay
  // queue. Maintenance, scrub, ECC-correction and fill-invalidation
  // operations with by_way set name a set (in line's low bits) and a way
  // instead of a line address.
  typedef struct packed {
    kn_op_e                  op;
    logic [KN_PORT_W-1:0]    port;
    logic                    io_port;
    logic [KN_ID_W-1:0]      axi_id;
    logic [KN_RSP_TAG_W-1:0] tag;
    logic [KN_LINE_W-1:0]    line;
    logic [KN_PART_W-1:0]    part;
    kn_hint_e                hint;
    logic                    stash;
    logic                    excl;
    logic                    full_line;
    logic [KN_WDB_W-1:0]     wdb_idx;
    kn_amo_t                 amo;
    logic                    by_way;
    logic [KN_WAY_W-1:0]     way;
    logic [KN_MSHR_W-1:0]    mshr;
    logic [KN_AGE_W-1:0]     age;
    logic                    replayed;
  } kn_pipe_op_t;

  // Replay causes, each woken by an event produced outside the tag pipe
  typedef enum logic [3:0] {
    KN_RPL_NONE          = 4'd0,
    KN_RPL_MSHR_FULL     = 4'd1,
    KN_RPL_SEC_FULL      = 4'd2,
    KN_RPL_MSHR_MERGE    = 4'd3,
    KN_RPL_WB_FULL       = 4'd4,
    KN_RPL_MTRK_FULL     = 4'd5,
    KN_RPL_RSP_FULL      = 4'd6,
    KN_RPL_RMW_LOCK      = 4'd7,
    KN_RPL_SET_PENDING   = 4'd8,
    KN_RPL_LINE_TRACKED  = 4'd9,
    KN_RPL_ORDER         = 4'd10,
    KN_RPL_NO_ALLOC_MSHR = 4'd11,
    KN_RPL_ERR_FULL      = 4'd12,
    KN_RPL_MON_BUSY      = 4'd13
  } kn_replay_e;

  // Tag entry as stored in a way RAM (tag width is a slice parameter, so
  // the tag itself is carried beside this state)
  typedef struct packed {
    logic                 valid;
    logic                 dirty;
    logic                 stash;
    logic [KN_PART_W-1:0] part;
  } kn_tag_state_t;

  // MSHR allocation from T4. The requester that misses is the first entry
  // of the list. fwd names the write-back entry that supplies the fill.
  typedef struct packed {
    logic [KN_LINE_W-1:0] line;
    logic [KN_WAY_W-1:0]  way;
    logic                 no_alloc;
    logic [KN_PART_W-1:0] part;
    logic                 dirty;
    logic                 stash;
    logic                 fwd;
    logic [KN_WB_W-1:0]   fwd_idx;
    logic                 wait_wb;
    logic                 wr_reserved;
    logic [KN_WB_W-1:0]   wr_wb_idx;
    logic [KN_MTRK_W-1:0] wr_trk_idx;
  } kn_mshr_alloc_t;

  // One requester on an MSHR list, answered by the fill merge in order
  typedef struct packed {
    kn_op_e                  op;
    logic [KN_PORT_W-1:0]    port;
    logic [KN_ID_W-1:0]      axi_id;
    logic [KN_RSP_TAG_W-1:0] tag;
    logic                    excl;
    logic                    has_wdb;
    logic [KN_WDB_W-1:0]     wdb_idx;
    kn_amo_t                 amo;
  } kn_sec_t;

  // MSHR state as the fill merge reads it
  typedef struct packed {
    logic [KN_LINE_W-1:0] line;
    logic [KN_WAY_W-1:0]  way;
    logic                 no_alloc;
    logic [KN_PART_W-1:0] part;
    logic [KN_SEC_W:0]    count;
    logic                 wr_reserved;
    logic [KN_WB_W-1:0]   wr_wb_idx;
    logic [KN_MTRK_W-1:0] wr_trk_idx;
  } kn_mshr_info_t;

  // Fill data from kn_mem (memory R beat or read-after-evict copy)
  typedef struct packed {
    logic [KN_MSHR_W-1:0] mshr;
    kn_resp_e             resp;
    logic [KN_DATA_W-1:0] data;
  } kn_fill_t;

  // Data-array operations issued at T5
  typedef enum logic [3:0] {
    KN_DOP_NONE         = 4'd0,
    KN_DOP_READ         = 4'd1,
    KN_DOP_WRITE_FULL   = 4'd2,
    KN_DOP_RMW          = 4'd3,
    KN_DOP_VICTIM       = 4'd4,
    KN_DOP_WRITE_AROUND = 4'd5,
    KN_DOP_ECC_FIX      = 4'd6,
    KN_DOP_SCRUB        = 4'd7,
    KN_DOP_CLEAN        = 4'd8
  } kn_dop_e;

  // A T5 issue to kn_data. victim asks for a victim read of the row into
  // write-back entry wb_idx before the operation itself (allocating
  // full-line writes over a dirty line). ack_late sends the write
  // acknowledgement after the ECC check of the RMW read. line is the line
  // that the way holds when its row is read, which for a victim or clean
  // read is the victim's line, and goes into the row's error records.
  typedef struct packed {
    kn_dop_e                 dop;
    logic [KN_SET_W_MAX-1:0] set;
    logic [KN_WAY_W-1:0]     way;
    logic [KN_LINE_W-1:0]    line;
    logic [KN_PORT_W-1:0]    port;
    logic [KN_RSP_TAG_W-1:0] tag;
    logic                    excl_ok;
    logic                    victim;
    logic [KN_WB_W-1:0]      wb_idx;
    logic [KN_WDB_W-1:0]     wdb_idx;
    kn_amo_t                 amo;
    logic                    ack_late;
    logic                    fix_tag;
  } kn_data_op_t;

  // Write-back buffer and memory write allocation from T4
  typedef struct packed {
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
    logic [KN_WB_W-1:0]   wb_idx;
    logic [KN_MTRK_W-1:0] trk_idx;
  } kn_mem_wr_alloc_t;

  // Line data into a write-back entry (victim read or write-around)
  typedef struct packed {
    logic [KN_WB_W-1:0]   wb_idx;
    logic [KN_DATA_W-1:0] data;
    logic [KN_STRB_W-1:0] strb;
  } kn_wb_data_t;

  // Partition configuration, broadcast from the register block
  typedef struct packed {
    logic [KN_WAYS-1:0]    way_mask;
    logic [KN_QUOTA_W-1:0] quota;
    logic [KN_QUOTA_W-1:0] stash_quota;
    logic                  reg_en;
    logic [KN_RATE_W-1:0]  rate;
    logic [KN_BURST_W-1:0] burst;
  } kn_part_cfg_t;

  // Global slice configuration, held static by the register block
  typedef struct packed {
    logic               scrub_en;
    logic [15:0]        scrub_interval;
    logic [4:0]         maint_share;
    logic [KN_WAYS-1:0] way_power;
  } kn_slice_cfg_t;

  // Maintenance commands
  typedef enum logic [1:0] {
    KN_MOP_CLEAN       = 2'd0,
    KN_MOP_INVAL       = 2'd1,
    KN_MOP_CLEAN_INVAL = 2'd2
  } kn_maint_op_e;

  typedef enum logic [1:0] {
    KN_MSCOPE_RANGE = 2'd0,
    KN_MSCOPE_PART  = 2'd1,
    KN_MSCOPE_ALL   = 2'd2
  } kn_maint_scope_e;

  typedef struct packed {
    kn_maint_op_e         op;
    kn_maint_scope_e      scope;
    logic [KN_PART_W-1:0] part;
    logic [KN_LINE_W-1:0] base;
    logic [KN_LINE_W-1:0] lines;
  } kn_maint_cmd_t;

  // ECC error injection into the next tag or data write of a slice
  typedef struct packed {
    logic       tag;
    logic       double_bit;
    logic [9:0] bit0;
    logic [9:0] bit1;
  } kn_inject_t;

  // Error events toward the log
  typedef enum logic [2:0] {
    KN_ERR_DATA_CE = 3'd0,
    KN_ERR_DATA_UE = 3'd1,
    KN_ERR_TAG_CE  = 3'd2,
    KN_ERR_TAG_UE  = 3'd3,
    KN_ERR_MEM_RD  = 3'd4,
    KN_ERR_MEM_WR  = 3'd5
  } kn_err_kind_e;

  // granule names the lowest failing data granule; resp is the response
  // the request that found the error was given
  typedef struct packed {
    kn_err_kind_e            kind;
    logic [KN_SET_W_MAX-1:0] set;
    logic [KN_WAY_W-1:0]     way;
    logic [KN_LINE_W-1:0]    line;
    logic [2:0]              granule;
    logic                    scrub;
    kn_resp_e                resp;
  } kn_err_t;

  // Status bus: one per-slice monitor read at a time
  typedef enum logic [2:0] {
    KN_STAT_OCC       = 3'd0,
    KN_STAT_STASH_OCC = 3'd1,
    KN_STAT_HITS      = 3'd2,
    KN_STAT_MISSES    = 3'd3,
    KN_STAT_MEM_BYTES = 3'd4,
    KN_STAT_SLICE     = 3'd5
  } kn_stat_kind_e;

  typedef struct packed {
    kn_stat_kind_e        kind;
    logic [KN_PART_W-1:0] part;
  } kn_stat_req_t;

  // Per-partition counter events from the tag pipe
  typedef struct packed {
    logic                 hit;
    logic                 miss;
    logic [KN_PART_W-1:0] part;
  } kn_hitmiss_t;

  // Slice hash: bit i of the slice index is the XOR of every line-address
  // bit j with j mod SLICE_W == i
  function automatic logic [KN_SLICE_W-1:0] kn_slice_hash(input logic [KN_LINE_W-1:0] line,
                                                          input int unsigned slice_w);
    logic [KN_SLICE_W-1:0] h;
    h = '0;
    for (int unsigned j = 0; j < KN_LINE_W; j++) begin
      if (slice_w != 0) h[j%slice_w] ^= line[j];
    end
    return h;
  endfunction

endpackage
