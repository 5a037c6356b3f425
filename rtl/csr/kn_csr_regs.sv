// Register file of the register block: interrupts, ECC injection,
// maintenance and way power commands, slice configuration, monitor requests
// and the error log.
//
// Writes arrive as one-cycle strobes from the APB decode with PWDATA, and the
// read value of the decoded register is returned in the same cycle. Commands
// towards the slices leave from flops.
module kn_csr_regs
  import kn_pkg::*;
  import kn_csr_pkg::*;
#(
    parameter int unsigned NUM_PORTS = KN_NUM_PORTS,
    parameter int unsigned NUM_CORE_PORTS = KN_NUM_CORE_PORTS,
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES,
    parameter int unsigned NUM_SETS = KN_NUM_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // Access from the APB decode
    input  kn_csr_reg_e          reg_sel_i,
    input  kn_stat_kind_e        mon_kind_i,
    input  logic          [ 2:0] reg_index_i,
    input  logic          [31:0] apb_pwdata_i,
    input  kn_csr_wr_t           wr_i,
    input  logic                 inject_withdraw_i,
    input  logic                 stat_read_i,
    input  logic                 stat_wait_i,
    input  logic                 init_done_i,
    output logic          [31:0] read_value_o,
    output logic                 stat_answer_o,
    output logic          [31:0] stat_value_o,

    // State that decides whether a write is legal
    output logic                 maint_busy_o,
    output logic                 power_busy_o,
    output logic [         31:0] maint_size_o,
    output logic [KN_LINE_W-1:0] maint_base_o,
    output logic                 inject_armed_o,

    output logic irq_o,

    // Global configuration
    output kn_slice_cfg_t csr_slice_cfg_o,

    // Maintenance and way power
    output logic                                        csr_slice_maint_start_o,
    output kn_maint_cmd_t                               csr_slice_maint_cmd_o,
    input  logic          [NUM_SLICES-1:0]              slice_csr_maint_done_i,
    input  logic          [NUM_SLICES-1:0][KN_WAYS-1:0] slice_csr_way_power_i,

    // ECC error injection, one slice at a time
    output logic       [NUM_SLICES-1:0] csr_slice_inject_o,
    output kn_inject_t                  csr_slice_inject_cfg_o,
    input  logic       [NUM_SLICES-1:0] slice_csr_inject_done_i,

    // Status bus
    output logic         [NUM_SLICES-1:0]       csr_slice_stat_req_o,
    output kn_stat_req_t                        csr_slice_stat_req_info_o,
    input  logic         [NUM_SLICES-1:0]       slice_csr_stat_valid_i,
    input  logic         [NUM_SLICES-1:0][63:0] slice_csr_stat_data_i,

    // Error events
    input  logic    [NUM_SLICES-1:0] slice_csr_err_valid_i,
    input  kn_err_t [NUM_SLICES-1:0] slice_csr_err_i,
    output logic    [NUM_SLICES-1:0] csr_slice_err_ready_o
);

  localparam int unsigned SetBits = $clog2(NUM_SETS);
  localparam logic [31:0] ConfigValue = {
    4'd0, 4'(SetBits), 8'(NUM_SLICES), 8'(NUM_CORE_PORTS), 8'(NUM_PORTS)
  };
  localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  // Interrupts
  logic [KN_IRQ_W-1:0] irq_status_q;
  logic [KN_IRQ_W-1:0] irq_enable_q;
  logic [KN_IRQ_W-1:0] irq_events;
  logic irq_q;

  // Injection
  logic inject_arm_q;
  logic inject_tag_q;
  logic inject_double_q;
  logic [3:0] inject_slice_q;
  logic [2:0] inject_granule_q;
  logic [6:0] inject_bit0_q;
  logic [6:0] inject_bit1_q;
  kn_inject_t inject_cfg_q;
  logic [SliceIdxW-1:0] inject_slice_idx;

  // Maintenance and way power
  logic [1:0] maint_op_q;
  logic [1:0] maint_scope_q;
  logic [KN_PART_W-1:0] maint_part_q;
  logic [31:6] maint_base_lo_q;
  logic [15:0] maint_base_hi_q;
  logic [31:0] maint_size_q;
  logic [KN_LINE_W-1:0] maint_base;
  logic maint_start_q;
  kn_maint_cmd_t maint_cmd_q;
  logic maint_busy_q;
  logic [NUM_SLICES-1:0] maint_done_prev_q;
  logic [NUM_SLICES-1:0] maint_seen_q;
  logic [NUM_SLICES-1:0] maint_seen_next;
  logic maint_complete;
  logic power_busy_q;
  logic power_match;

  // Slice configuration and monitors
  logic scrub_en_q;
  logic [15:0] scrub_interval_q;
  logic [4:0] share_slots_q;
  logic [KN_WAYS-1:0] way_power_q;
  logic [3:0] mon_slice_q;
  logic [KN_PART_W-1:0] mon_part_q;
  logic [15:0] mon_bytes_hi_q;
  logic [SliceIdxW-1:0] mon_slice_idx;
  logic [NUM_SLICES-1:0] stat_req_q;
  kn_stat_req_t stat_info_q;
  // Monitor answers are at most 48 bits wide
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] stat_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error log
  kn_err_rec_t log_head;
  logic log_valid;
  logic [KN_ERR_LOG_COUNT_W-1:0] log_count;
  logic log_overflow;
  logic [KN_ERR_KINDS-1:0][KN_ERR_CNT_W-1:0] err_count;
  logic [2:0] err_cnt_idx;
  logic event_corr;
  logic event_uncorr;
  logic event_mem;
  logic event_overflow;

  // Both selects are checked against NUM_SLICES when written
  assign mon_slice_idx = SliceIdxW'(mon_slice_q);
  assign inject_slice_idx = SliceIdxW'(inject_slice_q);

  // ---------------------------------------------------------------------
  // Interrupts

  always_comb begin
    irq_events = '0;
    irq_events[KN_IRQ_CORR] = event_corr;
    irq_events[KN_IRQ_UNCORR] = event_uncorr;
    irq_events[KN_IRQ_MEM_ERR] = event_mem;
    irq_events[KN_IRQ_LOG_OVERFLOW] = event_overflow;
    irq_events[KN_IRQ_MAINT_DONE] = maint_complete;
    irq_events[KN_IRQ_POWER_DONE] = (power_busy_q && power_match) ||
        (wr_i.way_power && (apb_pwdata_i[KN_WAYS-1:0] == way_power_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(wr_i.irq_status ? apb_pwdata_i[KN_IRQ_W-1:0] : '0)) |
          irq_events;
      if (wr_i.irq_enable) begin
        irq_enable_q <= apb_pwdata_i[KN_IRQ_W-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------
  // ECC injection

  // Codeword bit of one granule to its bank row position
  function automatic logic [9:0] inject_row_bit(input logic [2:0] granule,
                                                input logic [6:0] cw_bit);
    if (32'(cw_bit) < KN_GRAN_W) begin
      return 10'(granule) * 10'(KN_GRAN_W) + 10'(cw_bit);
    end
    return 10'(KN_DATA_W) + 10'(granule) * 10'(KN_GRAN_CHK_W) + 10'(cw_bit) - 10'(KN_GRAN_W);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_arm_q <= 1'b0;
      inject_tag_q <= 1'b0;
      inject_double_q <= 1'b0;
      inject_slice_q <= '0;
      inject_granule_q <= '0;
      inject_bit0_q <= '0;
      inject_bit1_q <= '0;
      inject_cfg_q <= '0;
    end else if (wr_i.inject) begin
      inject_arm_q <= apb_pwdata_i[0];
      inject_tag_q <= apb_pwdata_i[1];
      inject_double_q <= apb_pwdata_i[2];
      inject_slice_q <= apb_pwdata_i[7:4];
      inject_granule_q <= apb_pwdata_i[10:8];
      inject_bit0_q <= apb_pwdata_i[22:16];
      inject_bit1_q <= apb_pwdata_i[30:24];
      inject_cfg_q.tag <= apb_pwdata_i[1];
      inject_cfg_q.double_bit <= apb_pwdata_i[2];
      // Data flips are sent as a bit of the 576-bit bank row, which holds
      // the eight data granules first and their check bytes above them
      inject_cfg_q.bit0 <= apb_pwdata_i[1] ? 10'(apb_pwdata_i[22:16]) : inject_row_bit(
          apb_pwdata_i[10:8], apb_pwdata_i[22:16]
      );
      inject_cfg_q.bit1 <= apb_pwdata_i[1] ? 10'(apb_pwdata_i[30:24]) : inject_row_bit(
          apb_pwdata_i[10:8], apb_pwdata_i[30:24]
      );
    end else if (inject_arm_q && slice_csr_inject_done_i[inject_slice_idx]) begin
      inject_arm_q <= 1'b0;
    end
  end

  // The request is a level until the slice reports the flip. While a
  // replacing write waits it is dropped, so the slice never takes the new
  // request for the one it has already applied.
  always_comb begin
    csr_slice_inject_o = '0;
    csr_slice_inject_o[inject_slice_idx] = inject_arm_q && !inject_withdraw_i;
  end

  assign csr_slice_inject_cfg_o = inject_cfg_q;
  assign inject_armed_o = inject_arm_q;

  // ---------------------------------------------------------------------
  // Maintenance commands

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_op_q <= '0;
      maint_scope_q <= '0;
      maint_part_q <= '0;
      maint_base_lo_q <= '0;
      maint_base_hi_q <= '0;
      maint_size_q <= '0;
    end else begin
      if (wr_i.maint_cmd) begin
        maint_op_q <= apb_pwdata_i[1:0];
        maint_scope_q <= apb_pwdata_i[3:2];
        maint_part_q <= apb_pwdata_i[13:8];
      end
      if (wr_i.base_lo) begin
        maint_base_lo_q <= apb_pwdata_i[31:6];
      end
      if (wr_i.base_hi) begin
        maint_base_hi_q <= apb_pwdata_i[15:0];
      end
      if (wr_i.size) begin
        maint_size_q <= apb_pwdata_i;
      end
    end
  end

  assign maint_base   = {maint_base_hi_q, maint_base_lo_q};
  assign maint_base_o = maint_base;
  assign maint_size_o = maint_size_q;

  // The register OP encoding starts at 1 for clean
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q <= '0;
    end else if (wr_i.maint_start) begin
      maint_cmd_q.op <= kn_maint_op_e'(apb_pwdata_i[1:0] - 2'd1);
      maint_cmd_q.scope <= kn_maint_scope_e'(apb_pwdata_i[3:2]);
      maint_cmd_q.part <= apb_pwdata_i[13:8];
      maint_cmd_q.base <= maint_base;
      maint_cmd_q.lines <= KN_LINE_W'(maint_size_q);
    end
  end

  // A slice's done is counted on its rising edge, so a level left high by
  // the previous command is never taken for this one
  assign maint_seen_next = maint_seen_q | (slice_csr_maint_done_i & ~maint_done_prev_q);
  assign maint_complete  = maint_busy_q && !maint_start_q && (&maint_seen_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_start_q <= 1'b0;
      maint_busy_q <= 1'b0;
      maint_seen_q <= '0;
      maint_done_prev_q <= '0;
    end else begin
      maint_start_q <= wr_i.maint_start;
      maint_done_prev_q <= slice_csr_maint_done_i;
      if (wr_i.maint_start) begin
        maint_busy_q <= 1'b1;
        maint_seen_q <= '0;
      end else if (maint_complete) begin
        maint_busy_q <= 1'b0;
      end else if (maint_busy_q && !maint_start_q) begin
        maint_seen_q <= maint_seen_next;
      end
    end
  end

  assign csr_slice_maint_start_o = maint_start_q;
  assign csr_slice_maint_cmd_o   = maint_cmd_q;
  assign maint_busy_o            = maint_busy_q;

  // ---------------------------------------------------------------------
  // Scrub, share, way power and monitor selection

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q <= 1'b0;
      scrub_interval_q <= KN_SCRUB_INTERVAL_RESET;
      share_slots_q <= KN_SHARE_SLOTS_RESET;
      way_power_q <= '1;
      mon_slice_q <= '0;
      mon_part_q <= '0;
    end else begin
      if (wr_i.scrub) begin
        scrub_en_q <= apb_pwdata_i[0];
        scrub_interval_q <= apb_pwdata_i[31:16];
      end
      if (wr_i.share) begin
        share_slots_q <= apb_pwdata_i[4:0];
      end
      if (wr_i.way_power) begin
        way_power_q <= apb_pwdata_i[KN_WAYS-1:0];
      end
      if (wr_i.mon_select) begin
        mon_slice_q <= apb_pwdata_i[3:0];
        mon_part_q  <= apb_pwdata_i[13:8];
      end
    end
  end

  assign csr_slice_cfg_o = '{
          scrub_en: scrub_en_q,
          scrub_interval: scrub_interval_q,
          maint_share: share_slots_q[4:0],
          way_power: way_power_q
      };

  always_comb begin
    power_match = 1'b1;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (slice_csr_way_power_i[s] != way_power_q) begin
        power_match = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_busy_q <= 1'b0;
    end else if (wr_i.way_power) begin
      power_busy_q <= (apb_pwdata_i[KN_WAYS-1:0] != way_power_q);
    end else if (power_match) begin
      power_busy_q <= 1'b0;
    end
  end

  assign power_busy_o = power_busy_q;

  // ---------------------------------------------------------------------
  // Status bus

  assign stat_answer_o = stat_wait_i && slice_csr_stat_valid_i[mon_slice_idx];
  assign stat_data = slice_csr_stat_data_i[mon_slice_idx];

  always_comb begin
    unique case (stat_info_q.kind)
      KN_STAT_OCC, KN_STAT_STASH_OCC: stat_value_o = {16'd0, stat_data[15:0]};
      default: stat_value_o = stat_data[31:0];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_req_q <= '0;
      stat_info_q <= '0;
      mon_bytes_hi_q <= '0;
    end else begin
      stat_req_q <= '0;
      if (stat_read_i) begin
        stat_req_q[mon_slice_idx] <= 1'b1;
        stat_info_q.kind <= mon_kind_i;
        stat_info_q.part <= mon_part_q;
      end
      if (stat_answer_o && (stat_info_q.kind == KN_STAT_MEM_BYTES)) begin
        mon_bytes_hi_q <= stat_data[47:32];
      end
    end
  end

  assign csr_slice_stat_req_o = stat_req_q;
  assign csr_slice_stat_req_info_o = stat_info_q;

  // ---------------------------------------------------------------------
  // Error log and counters

  kn_csr_err_log #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS)
  ) u_err_log (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slice_csr_err_valid_i(slice_csr_err_valid_i),
      .slice_csr_err_i      (slice_csr_err_i),
      .csr_slice_err_ready_o(csr_slice_err_ready_o),
      .log_pop_i            (wr_i.err_ctrl && apb_pwdata_i[0]),
      .log_overflow_clear_i (wr_i.log_status && apb_pwdata_i[0]),
      .count_clear_i        (wr_i.err_ctrl && apb_pwdata_i[1]),
      .log_head_o           (log_head),
      .log_valid_o          (log_valid),
      .log_count_o          (log_count),
      .log_overflow_o       (log_overflow),
      .err_count_o          (err_count),
      .event_corr_o         (event_corr),
      .event_uncorr_o       (event_uncorr),
      .event_mem_o          (event_mem),
      .event_overflow_o     (event_overflow)
  );

  // ---------------------------------------------------------------------
  // Read data of the plain registers

  assign err_cnt_idx = reg_index_i;

  always_comb begin
    read_value_o = '0;
    unique case (reg_sel_i)
      REG_ID: read_value_o = KN_ID_VALUE;
      REG_VERSION: read_value_o = KN_VERSION_VALUE;
      REG_CONFIG: read_value_o = ConfigValue;
      REG_STATUS: read_value_o = {29'd0, power_busy_q, maint_busy_q, init_done_i};
      REG_IRQ_STATUS: read_value_o = 32'(irq_status_q);
      REG_IRQ_ENABLE: read_value_o = 32'(irq_enable_q);
      REG_ERR_CNT: begin
        if (err_cnt_idx < 3'(KN_ERR_KINDS)) begin
          read_value_o = err_count[err_cnt_idx];
        end
      end
      REG_LOG_STATUS: read_value_o = {20'd0, 4'(log_count), 7'd0, log_overflow};
      REG_LOG_INFO: begin
        if (log_valid) begin
          read_value_o = {
            3'd0,
            log_head.set,
            log_head.resp,
            log_head.scrub,
            log_head.granule,
            log_head.way,
            log_head.slice,
            log_head.kind,
            1'b1
          };
        end
      end
      REG_LOG_ADDR_LO: begin
        if (log_valid) begin
          read_value_o = {log_head.line[25:0], 6'd0};
        end
      end
      REG_LOG_ADDR_HI: begin
        if (log_valid) begin
          read_value_o = {16'd0, log_head.line[41:26]};
        end
      end
      REG_ECC_INJECT: begin
        read_value_o = {
          1'b0,
          inject_bit1_q,
          1'b0,
          inject_bit0_q,
          5'd0,
          inject_granule_q,
          inject_slice_q,
          1'b0,
          inject_double_q,
          inject_tag_q,
          inject_arm_q
        };
      end
      REG_MAINT_CMD: read_value_o = {18'd0, maint_part_q, 4'd0, maint_scope_q, maint_op_q};
      REG_MAINT_BASE_LO: read_value_o = {maint_base_lo_q, 6'd0};
      REG_MAINT_BASE_HI: read_value_o = {16'd0, maint_base_hi_q};
      REG_MAINT_SIZE: read_value_o = maint_size_q;
      REG_SCRUB_CTRL: read_value_o = {scrub_interval_q, 15'd0, scrub_en_q};
      REG_INTERNAL_SHARE: read_value_o = {27'd0, share_slots_q};
      REG_WAY_POWER: read_value_o = {16'd0, way_power_q};
      REG_MON_SELECT: read_value_o = {18'd0, mon_part_q, 4'd0, mon_slice_q};
      REG_MON_BYTES_HI: read_value_o = {16'd0, mon_bytes_hi_q};
      default: read_value_o = '0;
    endcase
  end

endmodule
