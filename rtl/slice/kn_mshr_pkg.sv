// Records between kn_mshr and kn_mem
package kn_mshr_pkg;
  import kn_pkg::*;

  // Memory read (fwd clear) or read-after-evict copy (fwd set) for one MSHR.
  // own_trk names the write entry that the MSHR reserved for its own merged
  // bytes, which must not hold back its read.
  typedef struct packed {
    logic                 fwd;
    logic [KN_MSHR_W-1:0] idx;
    logic [KN_LINE_W-1:0] line;
    logic [KN_PART_W-1:0] part;
    logic [KN_WB_W-1:0]   fwd_idx;
    logic                 own_trk;
    logic [KN_MTRK_W-1:0] own_trk_idx;
  } kn_mshr_req_t;

endpackage
