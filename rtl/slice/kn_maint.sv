// Maintenance walker, scrubber and way power sequencing of one slice.
//
// A command or a power change is one job at a time. A job walks its scope as
// tag-pipeline operations through one output register toward ingress: a short
// PA range by address (one candidate line per aligned group of NUM_SLICES
// lines, the one that hashes to this slice), everything else by set and way.
// When every issued operation has committed we snapshot the write-tracking
// vector and finish once those writes have their B. The scrubber shares the
// output register, taking turns with the walker when both have an operation,
// and is held off while a walk drains.
module kn_maint
  import kn_pkg::*;
#(
    parameter int unsigned NUM_SETS   = KN_NUM_SETS,
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES
) (
    input logic clk_i,
    input logic rst_ni,

    // Tied off by the top, so every slice is one module
    input logic [KN_SLICE_W-1:0] slice_idx_i,

    // Commands from the register block
    input  logic                        csr_maint_start_i,
    input  kn_maint_cmd_t               csr_maint_cmd_i,
    output logic                        maint_csr_done_o,
    // The internal share is applied by ingress
    /* verilator lint_off UNUSEDSIGNAL */
    input  kn_slice_cfg_t               csr_slice_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [KN_WAYS-1:0] maint_csr_way_power_o,

    // Operations into the pipe
    output logic          maint_ingress_valid_o,
    output kn_pipe_op_t   maint_ingress_op_o,
    input  logic          ingress_maint_ready_i,
    input  logic          tagpipe_maint_commit_i,
    // Replays need no action here, only the bound checker watches them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          tagpipe_maint_replay_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kn_maint_cmd_t maint_tagpipe_cmd_o,

    // Way power and tag initialization
    output logic [KN_WAYS-1:0] maint_tagpipe_alloc_ways_o,
    output logic [KN_WAYS-1:0] maint_tagpipe_pwr_down_o,
    output logic [KN_WAYS-1:0] maint_tagpipe_way_init_o,
    input  logic [KN_WAYS-1:0] tagpipe_maint_way_init_done_i,
    output logic [KN_WAYS-1:0] maint_data_pwr_down_o,

    // Tracked memory writes at the end of a walk
    input logic [KN_MTRK_DEPTH-1:0] mem_maint_trk_busy_i
);

  localparam int unsigned SetW = $clog2(NUM_SETS);
  localparam int unsigned SliceW = $clog2(NUM_SLICES);
  localparam int unsigned LinesPerSlice = NUM_SETS * KN_WAYS;
  localparam logic [KN_LINE_W-1:0] GroupMask = KN_LINE_W'(NUM_SLICES - 1);
  localparam int unsigned OutstandingW = 8;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WALK_ADDR,
    ST_WALK_WAY,
    ST_DRAIN,
    ST_WAIT_TRACKED,
    ST_POWER_RELEASE,
    ST_POWER_INIT
  } state_e;

  state_e state_q;

  // Jobs
  logic cmd_pending_q;
  kn_maint_cmd_t cmd_q;
  kn_maint_cmd_t filter_q;
  kn_op_e walk_op_q;
  logic job_power_q;
  logic [KN_WAY_W-1:0] job_way_q;
  logic done_q;
  logic [KN_WAYS-1:0] powered_q;
  logic [KN_WAYS-1:0] pwr_down_q;
  logic [KN_WAYS-1:0] way_init_q;
  logic [KN_WAYS-1:0] power_diff;
  logic [KN_WAYS-1:0] power_pick;
  logic [KN_WAY_W-1:0] power_way;
  logic cmd_by_addr;
  logic [KN_LINE_W:0] cmd_end;
  kn_op_e cmd_op;

  // Address walk
  logic [KN_LINE_W-1:0] block_q;
  logic [KN_LINE_W-1:0] last_block_q;
  logic [KN_LINE_W-1:0] base_q;
  logic [KN_LINE_W:0] end_q;
  logic [KN_LINE_W-1:0] block_hash;
  logic [KN_LINE_W-1:0] candidate;
  logic candidate_in_range;

  // Set and way walk
  logic [SetW-1:0] set_q;
  logic [KN_WAYS-1:0] ways_left_q;
  logic [KN_WAYS-1:0] walk_ways_q;
  logic [KN_WAYS-1:0] way_pick;
  logic [KN_WAYS-1:0] ways_rest;
  logic [KN_WAY_W-1:0] walk_way;

  // Walker step
  logic walker_active;
  logic walker_emit;
  logic walker_want;
  logic walker_first;
  logic walker_step;
  logic walker_last;
  kn_pipe_op_t walker_op;

  // Output register and commit accounting
  logic out_valid_q;
  kn_pipe_op_t out_op_q;
  logic out_free;
  logic out_accept;
  logic out_load;
  logic walker_turn_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic [KN_MTRK_DEPTH-1:0] snapshot_q;
  logic [KN_MTRK_DEPTH-1:0] snapshot_left;
  logic drain_done;
  logic walk_complete;

  // Scrubber
  logic [15:0] scrub_count_q;
  logic [SetW-1:0] scrub_set_q;
  logic [KN_WAY_W-1:0] scrub_way_q;
  logic scrub_due;
  logic scrub_allowed;
  logic scrub_want;
  logic scrub_take;
  logic [SetW-1:0] scrub_eff_set;
  logic [KN_WAY_W-1:0] scrub_eff_way;
  kn_pipe_op_t scrub_op;

  function automatic logic [KN_WAY_W-1:0] way_index(input logic [KN_WAYS-1:0] onehot);
    logic [KN_WAY_W-1:0] index;
    index = '0;
    for (int unsigned w = 0; w < KN_WAYS; w++) begin
      if (onehot[w]) begin
        index = index | KN_WAY_W'(w);
      end
    end
    return index;
  endfunction

  function automatic kn_pipe_op_t make_op(input kn_op_e op, input logic [KN_LINE_W-1:0] line,
                                          input logic by_way, input logic [KN_WAY_W-1:0] way,
                                          input logic [KN_PART_W-1:0] part);
    kn_pipe_op_t result;
    result = '0;
    result.op = op;
    result.line = line;
    result.part = part;
    result.hint = KN_HINT_NORMAL;
    result.by_way = by_way;
    result.way = way;
    return result;
  endfunction

  // ---------------------------------------------------------------------
  // Job selection

  assign power_diff = powered_q ^ csr_slice_cfg_i.way_power;
  assign power_pick = power_diff & ~(power_diff - 1'b1);
  assign power_way = way_index(power_pick);

  assign cmd_by_addr = (cmd_q.scope == KN_MSCOPE_RANGE) &&
      (cmd_q.lines < KN_LINE_W'(LinesPerSlice));
  assign cmd_end = {1'b0, cmd_q.base} + {1'b0, cmd_q.lines};

  always_comb begin
    unique case (cmd_q.op)
      KN_MOP_CLEAN: cmd_op = KN_OP_CLEAN;
      KN_MOP_INVAL: cmd_op = KN_OP_INVAL;
      default: cmd_op = KN_OP_CLEAN_INVAL;
    endcase
  end

  // ---------------------------------------------------------------------
  // Walkers

  // Inside an aligned group of NUM_SLICES lines the low line bits enter the
  // hash once each, so exactly one line of the group belongs to this slice
  assign block_hash = KN_LINE_W'(kn_slice_hash(block_q, SliceW));
  assign candidate = (block_q & ~GroupMask) | (GroupMask & (KN_LINE_W'(slice_idx_i) ^ block_hash));
  assign candidate_in_range = (candidate >= base_q) && ({1'b0, candidate} < end_q);

  assign way_pick = ways_left_q & ~(ways_left_q - 1'b1);
  assign ways_rest = ways_left_q & ~way_pick;
  assign walk_way = way_index(way_pick);

  assign walker_active = (state_q == ST_WALK_ADDR) || (state_q == ST_WALK_WAY);

  always_comb begin
    if (state_q == ST_WALK_ADDR) begin
      walker_emit = candidate_in_range;
      walker_last = (block_q == last_block_q);
      walker_op   = make_op(walk_op_q, candidate, 1'b0, '0, filter_q.part);
    end else begin
      walker_emit = (ways_left_q != '0);
      walker_last = (ways_rest == '0) && (set_q == SetW'(NUM_SETS - 1));
      walker_op   = make_op(walk_op_q, KN_LINE_W'(set_q), 1'b1, walk_way, filter_q.part);
    end
  end

  assign walker_want = walker_active && walker_emit;
  assign walker_first = walker_turn_q || !scrub_want;
  assign walker_step = walker_active && (!walker_emit || (out_free && walker_first));

  // ---------------------------------------------------------------------
  // Scrubber

  assign scrub_due = csr_slice_cfg_i.scrub_en && (scrub_count_q >= csr_slice_cfg_i.scrub_interval);
  assign scrub_allowed = (state_q != ST_DRAIN) && (powered_q != '0);
  assign scrub_want = scrub_due && scrub_allowed;

  // Walk and scrub take turns when both have an operation. A step that is
  // due whenever ingress frees the register would otherwise shut a walk out
  assign scrub_take = scrub_want && out_free && !(walker_want && walker_turn_q);

  // First powered way at or after the pointer
  always_comb begin
    logic [KN_WAYS-1:0] upper;
    logic [KN_WAYS-1:0] upper_pick;
    logic [KN_WAYS-1:0] lowest_pick;

    upper = powered_q & ~((KN_WAYS'(1) << scrub_way_q) - 1'b1);
    upper_pick = upper & ~(upper - 1'b1);
    lowest_pick = powered_q & ~(powered_q - 1'b1);
    if (upper != '0) begin
      scrub_eff_set = scrub_set_q;
      scrub_eff_way = way_index(upper_pick);
    end else begin
      scrub_eff_set = scrub_set_q + 1'b1;
      scrub_eff_way = way_index(lowest_pick);
    end
  end

  assign scrub_op = make_op(KN_OP_SCRUB, KN_LINE_W'(scrub_eff_set), 1'b1, scrub_eff_way, '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_count_q <= '0;
      scrub_set_q   <= '0;
      scrub_way_q   <= '0;
    end else begin
      if (!csr_slice_cfg_i.scrub_en) begin
        scrub_count_q <= '0;
      end else if (scrub_take) begin
        scrub_count_q <= 16'd1;
      end else if (!scrub_due) begin
        scrub_count_q <= scrub_count_q + 1'b1;
      end

      if (scrub_take) begin
        scrub_way_q <= scrub_eff_way + 1'b1;
        scrub_set_q <= (scrub_eff_way == KN_WAY_W'(KN_WAYS - 1)) ? scrub_eff_set + 1'b1 :
            scrub_eff_set;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Output register toward ingress

  assign out_free   = !out_valid_q || ingress_maint_ready_i;
  assign out_accept = out_valid_q && ingress_maint_ready_i;
  assign out_load   = out_free && (scrub_take || walker_want);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_op_q <= '0;
    end else if (out_free) begin
      out_valid_q <= scrub_take || walker_want;
      if (scrub_take) begin
        out_op_q <= scrub_op;
      end else if (walker_want) begin
        out_op_q <= walker_op;
      end
    end
  end

  // Turn of the walker: set by a scrub step, cleared by a walk operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_turn_q <= 1'b0;
    end else if (out_load) begin
      walker_turn_q <= scrub_take;
    end
  end

  assign maint_ingress_valid_o = out_valid_q;
  assign maint_ingress_op_o = out_op_q;

  // A replayed operation comes back through the replay queue by itself, so
  // only commits close it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (out_accept != tagpipe_maint_commit_i) begin
      outstanding_q <= out_accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Job sequencing

  assign snapshot_left = snapshot_q & mem_maint_trk_busy_i;
  assign drain_done = (state_q == ST_DRAIN) && !out_valid_q && (outstanding_q == '0);
  assign walk_complete = (state_q == ST_WAIT_TRACKED) && (snapshot_left == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      cmd_pending_q <= 1'b0;
      cmd_q <= '0;
      filter_q <= '0;
      walk_op_q <= KN_OP_NOP;
      job_power_q <= 1'b0;
      job_way_q <= '0;
      done_q <= 1'b0;
      powered_q <= '1;
      pwr_down_q <= '0;
      way_init_q <= '0;
      block_q <= '0;
      last_block_q <= '0;
      base_q <= '0;
      end_q <= '0;
      set_q <= '0;
      ways_left_q <= '0;
      walk_ways_q <= '0;
      snapshot_q <= '0;
    end else begin
      if (csr_maint_start_i) begin
        cmd_pending_q <= 1'b1;
        cmd_q <= csr_maint_cmd_i;
        done_q <= 1'b0;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (cmd_pending_q && !csr_maint_start_i) begin
            cmd_pending_q <= 1'b0;
            job_power_q <= 1'b0;
            filter_q <= cmd_q;
            walk_op_q <= cmd_op;
            base_q <= cmd_q.base;
            end_q <= cmd_end;
            block_q <= cmd_q.base & ~GroupMask;
            last_block_q <= (cmd_end[KN_LINE_W-1:0] - 1'b1) & ~GroupMask;
            set_q <= '0;
            ways_left_q <= powered_q;
            walk_ways_q <= powered_q;
            state_q <= cmd_by_addr ? ST_WALK_ADDR : ST_WALK_WAY;
          end else if (power_diff != '0) begin
            job_way_q <= power_way;
            if (powered_q[power_way]) begin
              // Power-down flush: every set of the way, filter off
              job_power_q <= 1'b1;
              filter_q <= '{
                  op: KN_MOP_CLEAN_INVAL,
                  scope: KN_MSCOPE_ALL,
                  part: '0,
                  base: '0,
                  lines: '0
              };
              walk_op_q <= KN_OP_CLEAN_INVAL;
              set_q <= '0;
              ways_left_q <= power_pick;
              walk_ways_q <= power_pick;
              state_q <= ST_WALK_WAY;
            end else begin
              pwr_down_q <= pwr_down_q & ~power_pick;
              state_q <= ST_POWER_RELEASE;
            end
          end
        end

        ST_WALK_ADDR: begin
          if (walker_step) begin
            block_q <= block_q + KN_LINE_W'(NUM_SLICES);
            if (walker_last) begin
              state_q <= ST_DRAIN;
            end
          end
        end

        ST_WALK_WAY: begin
          if (walker_step) begin
            if (ways_rest == '0) begin
              set_q <= set_q + 1'b1;
              ways_left_q <= walk_ways_q;
              if (walker_last) begin
                state_q <= ST_DRAIN;
              end
            end else begin
              ways_left_q <= ways_rest;
            end
          end
        end

        // Every issued operation committed: writes it caused are tracked now
        ST_DRAIN: begin
          if (drain_done) begin
            snapshot_q <= mem_maint_trk_busy_i;
            state_q <= ST_WAIT_TRACKED;
          end
        end

        ST_WAIT_TRACKED: begin
          snapshot_q <= snapshot_left;
          if (walk_complete) begin
            state_q <= ST_IDLE;
            if (job_power_q) begin
              pwr_down_q[job_way_q] <= 1'b1;
              powered_q[job_way_q]  <= 1'b0;
            end else begin
              done_q <= 1'b1;
            end
          end
        end

        // Power-up: RAMs on first, then rewrite the tags
        ST_POWER_RELEASE: begin
          way_init_q[job_way_q] <= 1'b1;
          state_q <= ST_POWER_INIT;
        end

        ST_POWER_INIT: begin
          if (tagpipe_maint_way_init_done_i[job_way_q]) begin
            way_init_q[job_way_q] <= 1'b0;
            powered_q[job_way_q] <= 1'b1;
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Outputs
  assign maint_csr_done_o = done_q;
  assign maint_csr_way_power_o = powered_q;
  assign maint_tagpipe_cmd_o = filter_q;
  assign maint_tagpipe_alloc_ways_o = powered_q & csr_slice_cfg_i.way_power;
  assign maint_tagpipe_pwr_down_o = pwr_down_q;
  assign maint_tagpipe_way_init_o = way_init_q;
  assign maint_data_pwr_down_o = pwr_down_q;

endmodule
