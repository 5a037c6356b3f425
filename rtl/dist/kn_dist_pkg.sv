// Burst decode and records local to the distribution unit
package kn_dist_pkg;

  import kn_pkg::*;

  localparam int unsigned KN_LEN_W = 8;
  localparam int unsigned KN_SIZE_W = 3;
  localparam int unsigned KN_LREQ_W = $clog2(KN_BEATS_MAX);
  localparam int unsigned KN_LANE_W = KN_OFFS_W;
  localparam int unsigned KN_LANE_END_W = KN_OFFS_W + 1;
  localparam int unsigned KN_WRAP_W = 8;

  // Shape of a burst. Line request j is the j-th run of consecutive beats in
  // one line; a WRAP can come back to the line it started in, and then that
  // line gets a second request. run_line is a WRAP run's line within the
  // aligned 256-byte block; INCR runs are consecutive lines.
  typedef struct packed {
    logic                                       err;
    logic                                       wrap;
    logic [KN_LREQ_W-1:0]                       lines_m1;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0]     run_line;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0]     beat_line;
    logic [KN_BEATS_MAX-1:0][KN_LANE_W-1:0]     beat_lo;
    logic [KN_BEATS_MAX-1:0][KN_LANE_END_W-1:0] beat_hi;
    logic [KN_BEATS_MAX-1:0]                    beat_end;
  } kn_dist_geom_t;

  // Accepted read burst
  typedef struct packed {
    logic [KN_ID_W-1:0]                     id;
    logic [KN_LINE_W-1:0]                   line;
    logic [KN_LEN_W-1:0]                    len;
    logic                                   err;
    logic                                   excl;
    logic                                   wrap;
    logic [KN_LREQ_W-1:0]                   lines_m1;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0] run_line;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0] beat_line;
    logic [KN_PART_W-1:0]                   part;
    kn_hint_e                               hint;
  } kn_dist_rd_burst_t;

  // Accepted write burst. local_ok bursts are answered OKAY at the port.
  typedef struct packed {
    logic [KN_ID_W-1:0]                         id;
    logic [KN_WTRK_W-1:0]                       trk;
    logic [KN_LINE_W-1:0]                       line;
    logic [KN_LEN_W-1:0]                        len;
    logic                                       err;
    logic                                       local_ok;
    logic                                       excl;
    kn_req_kind_e                               kind;
    kn_amo_t                                    amo;
    logic                                       wrap;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0]     run_line;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0]     beat_line;
    logic [KN_BEATS_MAX-1:0][KN_LANE_W-1:0]     beat_lo;
    logic [KN_BEATS_MAX-1:0][KN_LANE_END_W-1:0] beat_hi;
    logic [KN_BEATS_MAX-1:0]                    beat_end;
    logic [KN_PART_W-1:0]                       part;
    kn_hint_e                                   hint;
    logic                                       stash;
  } kn_dist_wr_burst_t;

  // Beat and line geometry of an INCR or WRAP burst on the 64-byte bus.
  // FIXED, the reserved burst type, more than four beats, beats wider than
  // the bus and the WRAP shapes AXI forbids (three beats, unaligned start)
  // come back as err.
  function automatic kn_dist_geom_t kn_dist_geometry(
      input logic [KN_WRAP_W-1:0] addr, input logic [KN_LEN_W-1:0] len,
      input logic [KN_SIZE_W-1:0] size, input logic [1:0] burst);
    kn_dist_geom_t geom;
    logic [KN_WRAP_W:0] nbytes;
    logic [KN_WRAP_W:0] total;
    logic [KN_WRAP_W-1:0] total_mask;
    logic [KN_WRAP_W-1:0] size_mask;
    logic [KN_OFFS_W-1:0] aligned;
    logic [KN_WRAP_W-1:0] start;
    logic [KN_WRAP_W-1:0] offset;
    logic [KN_BEATS_MAX-1:0][KN_LREQ_W-1:0] line_of;
    logic [KN_LREQ_W-1:0] run;

    geom = '0;
    nbytes = (KN_WRAP_W + 1)'(1) << size;
    size_mask = KN_WRAP_W'(nbytes - 1'b1);
    total = nbytes << (len[1:0] == 2'd3 ? 2 : (len[1:0] == 2'd1 ? 1 : 0));
    total_mask = KN_WRAP_W'(total - 1'b1);
    aligned = addr[KN_OFFS_W-1:0] & ~size_mask[KN_OFFS_W-1:0];
    line_of = '0;

    geom.err = (burst == KN_BURST_FIXED) || (burst == 2'b11) || (len > KN_LEN_W'(KN_BEATS_MAX - 1))
        || (size > KN_SIZE_W'(KN_OFFS_W));
    geom.wrap = (burst == KN_BURST_WRAP);
    if (geom.wrap && ((len[1:0] == 2'd2) || ((addr & size_mask) != '0))) begin
      geom.err = 1'b1;
    end

    // Beat offsets, from the first line for INCR and within the aligned
    // 256-byte block for WRAP
    for (int unsigned beat = 0; beat < KN_BEATS_MAX; beat++) begin
      if (geom.wrap) begin
        offset = (addr & ~total_mask) | ((addr + KN_WRAP_W'(beat * nbytes)) & total_mask);
        start  = offset;
      end else begin
        start  = {2'b00, aligned} + KN_WRAP_W'(beat * nbytes);
        offset = (beat == 0) ? {2'b00, addr[KN_OFFS_W-1:0]} : start;
      end
      line_of[beat] = offset[KN_WRAP_W-1:KN_OFFS_W];
      geom.beat_lo[beat] = offset[KN_OFFS_W-1:0];
      geom.beat_hi[beat] = KN_LANE_END_W'(start[KN_OFFS_W-1:0]) + KN_LANE_END_W'(nbytes);
    end

    // Runs of beats in one line
    run = '0;
    geom.run_line[0] = line_of[0];
    for (int unsigned beat = 0; beat < KN_BEATS_MAX; beat++) begin
      if (KN_LEN_W'(beat) <= len) begin
        if ((beat > 0) && (line_of[beat] != line_of[beat-1])) begin
          run = run + 1'b1;
          geom.run_line[run] = line_of[beat];
        end
        geom.beat_line[beat] = run;
        geom.beat_end[beat]  = (KN_LEN_W'(beat) == len);
        if ((beat + 1 < KN_BEATS_MAX) && (line_of[beat+1] != line_of[beat])) begin
          geom.beat_end[beat] = 1'b1;
        end
      end
    end
    geom.lines_m1 = run;

    if (geom.err) begin
      geom.lines_m1  = '0;
      geom.beat_line = '0;
    end
    return geom;
  endfunction

  // Line address of line request j
  function automatic logic [KN_LINE_W-1:0] kn_dist_line_addr(
      input logic [KN_LINE_W-1:0] first, input logic wrap, input logic [KN_LREQ_W-1:0] run_line,
      input logic [KN_LREQ_W-1:0] index);
    logic [KN_LINE_W-1:0] line;
    if (wrap) begin
      line = {first[KN_LINE_W-1:KN_LREQ_W], run_line};
    end else begin
      line = first + KN_LINE_W'(index);
    end
    return line;
  endfunction

  // Operand size check of an atomic
  function automatic logic kn_dist_amo_bad(
      input logic [KN_AMO_OP_W-1:0] op, input logic [KN_LEN_W-1:0] len,
      input logic [KN_SIZE_W-1:0] size, input logic [1:0] burst, input logic lock,
      input logic [KN_OFFS_W-1:0] addr);
    logic bad;
    logic [KN_OFFS_W-1:0] size_mask;
    size_mask = KN_OFFS_W'((7'd1 << size) - 7'd1);
    bad = (op > KN_AMO_OP_W'(KN_AMO_XOR)) || (len != '0) || (burst == KN_BURST_FIXED)
        || (burst == 2'b11) || lock || ((addr & size_mask) != '0);
    if (op == KN_AMO_OP_W'(KN_AMO_CAS)) begin
      bad = bad || !((size == 3'd3) || (size == 3'd4));
    end else begin
      bad = bad || !((size == 3'd2) || (size == 3'd3));
    end
    return bad;
  endfunction

  // Response lane entries as they reach a port
  typedef struct packed {
    logic [KN_ROB_W-1:0]  slot;
    kn_resp_e             resp;
    logic [KN_DATA_W-1:0] data;
  } kn_dist_rdata_t;

  typedef struct packed {
    logic [KN_WTRK_W-1:0]  idx;
    kn_resp_e              resp;
    logic [KN_BUSER_W-1:0] amo;
  } kn_dist_ack_t;

endpackage
