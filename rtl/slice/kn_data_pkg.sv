// Local records of the data unit
package kn_data_pkg;
  import kn_pkg::*;

  // Check bits of a granule that keeps merged bytes over an uncorrectable
  // error are the fresh code XORed with this syndrome. Its weight is even, so
  // the granule always decodes as a double error until a covering write.
  localparam logic [KN_GRAN_CHK_W-1:0] KN_POISON_SYNDROME = 8'h03;

  localparam int unsigned KN_BANK_QUEUE_DEPTH = 8;
  localparam int unsigned KN_FILL_QUEUE_DEPTH = 4;
  localparam int unsigned KN_ERR_FIFO_DEPTH = 4;
  // Stages whose read-modify-write locks its row: access, row, read, modify,
  // write
  localparam int unsigned KN_RMW_STAGES = 5;
  // At least one entry for each read in the access, row and read stages
  localparam int unsigned KN_FIX_FIFO_DEPTH = 4;

  // What the fill merge leaves behind once a list walk ends
  typedef enum logic [1:0] {
    KN_FILL_NONE = 2'd0,
    KN_FILL_BANK = 2'd1,
    KN_FILL_WB   = 2'd2
  } kn_fill_kind_e;

  typedef struct packed {
    logic [KN_MSHR_W-1:0]    mshr;
    logic                    err;
    kn_fill_kind_e           kind;
    logic [KN_SET_W_MAX-1:0] set;
    logic [KN_WAY_W-1:0]     way;
    logic [KN_WB_W-1:0]      wb_idx;
    logic [KN_STRB_W-1:0]    strb;
    logic [KN_DATA_W-1:0]    data;
  } kn_fill_line_t;

  // Bank access after issue: the record of the access and read stages.
  // log_err and ask_fix mark the reads that may push an error event or a
  // correction request, for which the issue kept a FIFO entry.
  typedef struct packed {
    kn_data_op_t          op;
    kn_dop_e              dop;
    logic [KN_BANK_W-1:0] bank;
    logic                 rmw;
    logic                 log_err;
    logic                 ask_fix;
  } kn_data_rd_t;

  // Modify stage of a read-modify-write
  typedef struct packed {
    kn_data_op_t          op;
    logic [KN_BANK_W-1:0] bank;
    logic [KN_DATA_W-1:0] data;
    logic [KN_GRANS-1:0]  double_err;
    kn_wdata_t            wdata;
  } kn_data_mod_t;

  // Write stage of a read-modify-write
  typedef struct packed {
    logic [KN_BANK_W-1:0]    bank;
    logic [KN_SET_W_MAX-1:0] set;
    logic [KN_WAY_W-1:0]     way;
    logic [KN_DATA_W-1:0]    data;
    logic [KN_GRANS-1:0]     poison;
  } kn_data_wr_t;

  // Full-line write waiting for its write-data buffer line
  typedef struct packed {
    logic [KN_BANK_W-1:0]    bank;
    logic [KN_SET_W_MAX-1:0] set;
    logic [KN_WAY_W-1:0]     way;
  } kn_data_full_t;

  // ECC correction request toward ingress
  typedef struct packed {
    logic [KN_SET_W_MAX-1:0] set;
    logic [KN_WAY_W-1:0]     way;
  } kn_data_fix_t;

endpackage
