// APB4 register block: identification, partition table, commands, error
// log, interrupts and monitor reads.
//
// Every access is decoded once, in its setup cycle or, while the slices are
// still initializing, in the first cycle after they are done. Plain registers
// answer with no wait state from response flops. A partition-table write reads
// the entry from the table RAM, merges the field, writes it back and
// broadcasts the whole entry to the slices together with PREADY, and a
// monitor read holds PREADY low until the selected slice answers.
module kn_csr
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

    // APB4
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic [15:0] apb_paddr_i,
    input  logic        apb_pwrite_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    // PPROT carries no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,
    output logic        irq_o,

    // Slices ready after reset
    input logic [NUM_SLICES-1:0] slice_csr_init_done_i,

    // Partition table broadcast and global configuration
    output logic                          csr_slice_part_wr_o,
    output logic          [KN_PART_W-1:0] csr_slice_part_wr_idx_o,
    output kn_part_cfg_t                  csr_slice_part_wr_cfg_o,
    output kn_slice_cfg_t                 csr_slice_cfg_o,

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
  localparam int unsigned LinesPerSlice = NUM_SETS * KN_WAYS;
  localparam int unsigned TagW = KN_LINE_W - SetBits;
  localparam int unsigned TagCwW = KN_TAG_STATE_W + TagW + KN_TAG_CHK_W;
  localparam logic [KN_QUOTA_W:0] QuotaMax = (KN_QUOTA_W + 1)'(LinesPerSlice);
  localparam logic [31:0] ConfigValue = {
    4'd0, 4'(SetBits), 8'(NUM_SLICES), 8'(NUM_CORE_PORTS), 8'(NUM_PORTS)
  };
  localparam int unsigned PartRamW = $bits(kn_part_cfg_t);
  localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  localparam kn_part_cfg_t PartReset = '{
      way_mask: '1,
      quota: KN_QUOTA_W'(LinesPerSlice),
      stash_quota: KN_QUOTA_W'(LinesPerSlice),
      reg_en: 1'b0,
      rate: KN_RATE_RESET,
      burst: KN_BURST_RESET
  };

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CONFIG,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERR_CNT,
    REG_LOG_STATUS,
    REG_LOG_INFO,
    REG_LOG_ADDR_LO,
    REG_LOG_ADDR_HI,
    REG_ERR_CTRL,
    REG_ECC_INJECT,
    REG_MAINT_CMD,
    REG_MAINT_BASE_LO,
    REG_MAINT_BASE_HI,
    REG_MAINT_SIZE,
    REG_SCRUB_CTRL,
    REG_INTERNAL_SHARE,
    REG_WAY_POWER,
    REG_MON_SELECT,
    REG_MON_STAT,
    REG_MON_BYTES_HI,
    REG_PART
  } reg_e;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_INIT_WAIT,
    APB_PART_WRITE,
    APB_STAT_WAIT,
    APB_RESPOND
  } apb_state_e;

  // Initialization
  logic part_init_busy_q;
  logic [KN_PART_W-1:0] part_init_idx_q;
  logic init_done_q;

  // Access decode
  apb_state_e apb_state_q;
  logic apb_setup;
  logic eval;
  reg_e reg_sel;
  logic reg_read_only;
  logic reg_bad_value;
  logic access_err;
  logic write_ok;
  logic [2:0] err_cnt_idx;
  kn_stat_kind_e mon_kind;
  logic [1:0] part_field;
  logic [KN_PART_W-1:0] part_idx;

  // Response
  logic apb_pready_q;
  logic apb_pslverr_q;
  logic [31:0] rsp_rdata_q;
  logic rsp_part_q;
  logic [31:0] read_value;
  logic [31:0] part_read_value;

  // Registers
  logic [KN_IRQ_W-1:0] irq_status_q;
  logic [KN_IRQ_W-1:0] irq_enable_q;
  logic [KN_IRQ_W-1:0] irq_events;
  logic irq_q;
  logic inject_arm_q;
  logic inject_tag_q;
  logic inject_double_q;
  logic [3:0] inject_slice_q;
  logic [2:0] inject_granule_q;
  logic [6:0] inject_bit0_q;
  logic [6:0] inject_bit1_q;
  kn_inject_t inject_cfg_q;
  logic [1:0] maint_op_q;
  logic [1:0] maint_scope_q;
  logic [KN_PART_W-1:0] maint_part_q;
  logic [31:6] maint_base_lo_q;
  logic [15:0] maint_base_hi_q;
  logic [31:0] maint_size_q;
  logic scrub_en_q;
  logic [15:0] scrub_interval_q;
  logic [4:0] share_slots_q;
  logic [KN_WAYS-1:0] way_power_q;
  logic [3:0] mon_slice_q;
  logic [KN_PART_W-1:0] mon_part_q;
  logic [15:0] mon_bytes_hi_q;
  logic [SliceIdxW-1:0] mon_slice_idx;
  logic [SliceIdxW-1:0] inject_slice_idx;

  // Maintenance and power tracking
  logic maint_start_q;
  kn_maint_cmd_t maint_cmd_q;
  logic maint_busy_q;
  logic [NUM_SLICES-1:0] maint_done_prev_q;
  logic [NUM_SLICES-1:0] maint_seen_q;
  logic [NUM_SLICES-1:0] maint_seen_next;
  logic maint_complete;
  logic power_busy_q;
  logic power_match;

  // Write strobes
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_log_status;
  logic wr_err_ctrl;
  logic wr_inject;
  logic wr_maint_cmd;
  logic maint_start;
  logic wr_base_lo;
  logic wr_base_hi;
  logic wr_size;
  logic wr_scrub;
  logic wr_share;
  logic wr_way_power;
  logic wr_mon_select;
  logic part_read;
  logic part_write;
  logic stat_read;

  // Partition table RAM
  logic part_ram_we;
  logic [KN_PART_W-1:0] part_ram_waddr;
  kn_part_cfg_t part_ram_wdata;
  kn_part_cfg_t part_ram_rdata;
  logic [PartRamW-1:0] part_ram_rdata_raw;
  logic [KN_PART_W-1:0] part_idx_q;
  logic [1:0] part_field_q;
  logic [31:0] wdata_q;
  kn_part_cfg_t part_merged;
  logic part_wr_q;
  logic [KN_PART_W-1:0] part_wr_idx_q;
  kn_part_cfg_t part_wr_cfg_q;

  // Status bus
  logic [NUM_SLICES-1:0] stat_req_q;
  kn_stat_req_t stat_info_q;
  logic stat_answer;
  // Monitor answers are at most 48 bits wide
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] stat_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] stat_value;

  // Error log
  kn_err_rec_t log_head;
  logic log_valid;
  logic [KN_ERR_LOG_COUNT_W-1:0] log_count;
  logic log_overflow;
  logic [KN_ERR_KINDS-1:0][KN_ERR_CNT_W-1:0] err_count;
  logic event_corr;
  logic event_uncorr;
  logic event_mem;
  logic event_overflow;
  logic [KN_LINE_W:0] maint_range_end;
  logic [KN_LINE_W-1:0] maint_base;

  // ---------------------------------------------------------------------
  // Initialization: our own table copy, then every slice

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_init_busy_q <= 1'b1;
      part_init_idx_q  <= '0;
    end else if (part_init_busy_q) begin
      part_init_idx_q  <= part_init_idx_q + 1'b1;
      part_init_busy_q <= (part_init_idx_q != KN_PART_W'(KN_PARTS - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= !part_init_busy_q && (&slice_csr_init_done_i);
    end
  end

  // ---------------------------------------------------------------------
  // Address decode

  assign apb_setup = apb_psel_i && !apb_penable_i;
  assign eval = init_done_q && (((apb_state_q == APB_IDLE) && apb_setup) ||
                                 (apb_state_q == APB_INIT_WAIT));

  assign err_cnt_idx = apb_paddr_i[4:2];
  assign part_idx = apb_paddr_i[9:4];
  assign part_field = apb_paddr_i[3:2];

  always_comb begin
    reg_sel  = REG_NONE;
    mon_kind = KN_STAT_OCC;
    if (apb_paddr_i[15:10] == KN_REG_PART_PAGE) begin
      if (part_field != 2'd3) begin
        reg_sel = REG_PART;
      end
    end else begin
      unique case (apb_paddr_i)
        KN_REG_ID: reg_sel = REG_ID;
        KN_REG_VERSION: reg_sel = REG_VERSION;
        KN_REG_CONFIG: reg_sel = REG_CONFIG;
        KN_REG_STATUS: reg_sel = REG_STATUS;
        KN_REG_IRQ_STATUS: reg_sel = REG_IRQ_STATUS;
        KN_REG_IRQ_ENABLE: reg_sel = REG_IRQ_ENABLE;
        KN_REG_ERR_LOG_STATUS: reg_sel = REG_LOG_STATUS;
        KN_REG_ERR_LOG_INFO: reg_sel = REG_LOG_INFO;
        KN_REG_ERR_LOG_ADDR_LO: reg_sel = REG_LOG_ADDR_LO;
        KN_REG_ERR_LOG_ADDR_HI: reg_sel = REG_LOG_ADDR_HI;
        KN_REG_ERR_CTRL: reg_sel = REG_ERR_CTRL;
        KN_REG_ECC_INJECT: reg_sel = REG_ECC_INJECT;
        KN_REG_MAINT_CMD: reg_sel = REG_MAINT_CMD;
        KN_REG_MAINT_BASE_LO: reg_sel = REG_MAINT_BASE_LO;
        KN_REG_MAINT_BASE_HI: reg_sel = REG_MAINT_BASE_HI;
        KN_REG_MAINT_SIZE: reg_sel = REG_MAINT_SIZE;
        KN_REG_SCRUB_CTRL: reg_sel = REG_SCRUB_CTRL;
        KN_REG_INTERNAL_SHARE: reg_sel = REG_INTERNAL_SHARE;
        KN_REG_WAY_POWER: reg_sel = REG_WAY_POWER;
        KN_REG_MON_SELECT: reg_sel = REG_MON_SELECT;
        KN_REG_MON_OCCUPANCY: begin
          reg_sel  = REG_MON_STAT;
          mon_kind = KN_STAT_OCC;
        end
        KN_REG_MON_STASH_OCCUPANCY: begin
          reg_sel  = REG_MON_STAT;
          mon_kind = KN_STAT_STASH_OCC;
        end
        KN_REG_MON_HITS: begin
          reg_sel  = REG_MON_STAT;
          mon_kind = KN_STAT_HITS;
        end
        KN_REG_MON_MISSES: begin
          reg_sel  = REG_MON_STAT;
          mon_kind = KN_STAT_MISSES;
        end
        KN_REG_MON_MEM_BYTES_LO: begin
          reg_sel  = REG_MON_STAT;
          mon_kind = KN_STAT_MEM_BYTES;
        end
        KN_REG_MON_MEM_BYTES_HI: reg_sel = REG_MON_BYTES_HI;
        default: begin
          if ((apb_paddr_i >= KN_REG_ERR_CNT_FIRST) && (apb_paddr_i <= KN_REG_ERR_CNT_LAST) &&
              (apb_paddr_i[1:0] == 2'b00)) begin
            reg_sel = REG_ERR_CNT;
          end
        end
      endcase
    end
  end

  always_comb begin
    unique case (reg_sel)
      REG_ID, REG_VERSION, REG_CONFIG, REG_STATUS, REG_ERR_CNT, REG_LOG_INFO, REG_LOG_ADDR_LO,
      REG_LOG_ADDR_HI, REG_MON_STAT, REG_MON_BYTES_HI:
      reg_read_only = 1'b1;
      default: reg_read_only = 1'b0;
    endcase
  end

  // Illegal values of a write
  assign maint_base = {maint_base_hi_q, maint_base_lo_q};
  assign maint_range_end = {1'b0, maint_base} + (KN_LINE_W + 1)'(maint_size_q);

  always_comb begin
    logic [4:0] slice_field;
    logic [6:0] cw_width;
    logic [1:0] op_field;
    logic [1:0] scope_field;

    reg_bad_value = 1'b0;
    slice_field = {1'b0, apb_pwdata_i[7:4]};
    cw_width = apb_pwdata_i[1] ? 7'(TagCwW) : 7'(KN_DATA_CW_W);
    op_field = apb_pwdata_i[1:0];
    scope_field = apb_pwdata_i[3:2];
    unique case (reg_sel)
      REG_ECC_INJECT: begin
        if (apb_pwdata_i[0]) begin
          reg_bad_value = (slice_field >= 5'(NUM_SLICES)) || (apb_pwdata_i[22:16] >= cw_width) ||
              (apb_pwdata_i[2] && ((apb_pwdata_i[30:24] >= cw_width) ||
                                   (apb_pwdata_i[22:16] == apb_pwdata_i[30:24])));
        end
      end
      REG_MAINT_CMD: begin
        if (apb_pwdata_i[31]) begin
          reg_bad_value = maint_busy_q || (op_field == 2'd0) || (scope_field == 2'd3) ||
              ((scope_field == 2'd0) && ((maint_size_q == '0) ||
                                         (maint_range_end > (KN_LINE_W + 1)'(1) << KN_LINE_W)));
        end
      end
      REG_SCRUB_CTRL: reg_bad_value = (apb_pwdata_i[31:16] == '0);
      REG_INTERNAL_SHARE:
      reg_bad_value = (apb_pwdata_i[4:0] == '0) || (apb_pwdata_i[4:0] > KN_SHARE_SLOTS_MAX);
      REG_WAY_POWER: reg_bad_value = power_busy_q;
      REG_MON_SELECT: reg_bad_value = ({1'b0, apb_pwdata_i[3:0]} >= 5'(NUM_SLICES));
      REG_PART: begin
        unique case (part_field)
          KN_PART_FIELD_QUOTA:
          reg_bad_value = ({1'b0, apb_pwdata_i[15:0]} > QuotaMax) ||
              ({1'b0, apb_pwdata_i[31:16]} > QuotaMax);
          KN_PART_FIELD_REGULATOR:
          reg_bad_value = (apb_pwdata_i[8:0] == '0) || (apb_pwdata_i[8:0] > 9'(KN_RATE_MAX)) ||
              (apb_pwdata_i[27:16] == '0);
          default: reg_bad_value = 1'b0;
        endcase
      end
      default: reg_bad_value = 1'b0;
    endcase
  end

  assign access_err = (reg_sel == REG_NONE) || (apb_paddr_i[1:0] != 2'b00) ||
      (apb_pwrite_i && (reg_read_only || (apb_pstrb_i != 4'hF) || reg_bad_value));
  assign write_ok = eval && apb_pwrite_i && !access_err;

  assign wr_irq_status = write_ok && (reg_sel == REG_IRQ_STATUS);
  assign wr_irq_enable = write_ok && (reg_sel == REG_IRQ_ENABLE);
  assign wr_log_status = write_ok && (reg_sel == REG_LOG_STATUS);
  assign wr_err_ctrl = write_ok && (reg_sel == REG_ERR_CTRL);
  assign wr_inject = write_ok && (reg_sel == REG_ECC_INJECT);
  assign wr_maint_cmd = write_ok && (reg_sel == REG_MAINT_CMD);
  assign maint_start = wr_maint_cmd && apb_pwdata_i[31];
  assign wr_base_lo = write_ok && (reg_sel == REG_MAINT_BASE_LO);
  assign wr_base_hi = write_ok && (reg_sel == REG_MAINT_BASE_HI);
  assign wr_size = write_ok && (reg_sel == REG_MAINT_SIZE);
  assign wr_scrub = write_ok && (reg_sel == REG_SCRUB_CTRL);
  assign wr_share = write_ok && (reg_sel == REG_INTERNAL_SHARE);
  assign wr_way_power = write_ok && (reg_sel == REG_WAY_POWER);
  assign wr_mon_select = write_ok && (reg_sel == REG_MON_SELECT);
  assign part_write = write_ok && (reg_sel == REG_PART);
  assign part_read = eval && !apb_pwrite_i && !access_err && (reg_sel == REG_PART);
  assign stat_read = eval && !apb_pwrite_i && !access_err && (reg_sel == REG_MON_STAT);

  // ---------------------------------------------------------------------
  // Read data of the plain registers

  always_comb begin
    read_value = '0;
    unique case (reg_sel)
      REG_ID: read_value = KN_ID_VALUE;
      REG_VERSION: read_value = KN_VERSION_VALUE;
      REG_CONFIG: read_value = ConfigValue;
      REG_STATUS: read_value = {29'd0, power_busy_q, maint_busy_q, init_done_q};
      REG_IRQ_STATUS: read_value = 32'(irq_status_q);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable_q);
      REG_ERR_CNT: begin
        if (err_cnt_idx < 3'(KN_ERR_KINDS)) begin
          read_value = err_count[err_cnt_idx];
        end
      end
      REG_LOG_STATUS: read_value = {20'd0, 4'(log_count), 7'd0, log_overflow};
      REG_LOG_INFO: begin
        if (log_valid) begin
          read_value = {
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
          read_value = {log_head.line[25:0], 6'd0};
        end
      end
      REG_LOG_ADDR_HI: begin
        if (log_valid) begin
          read_value = {16'd0, log_head.line[41:26]};
        end
      end
      REG_ECC_INJECT: begin
        read_value = {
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
      REG_MAINT_CMD: read_value = {18'd0, maint_part_q, 4'd0, maint_scope_q, maint_op_q};
      REG_MAINT_BASE_LO: read_value = {maint_base_lo_q, 6'd0};
      REG_MAINT_BASE_HI: read_value = {16'd0, maint_base_hi_q};
      REG_MAINT_SIZE: read_value = maint_size_q;
      REG_SCRUB_CTRL: read_value = {scrub_interval_q, 15'd0, scrub_en_q};
      REG_INTERNAL_SHARE: read_value = {27'd0, share_slots_q};
      REG_WAY_POWER: read_value = {16'd0, way_power_q};
      REG_MON_SELECT: read_value = {18'd0, mon_part_q, 4'd0, mon_slice_q};
      REG_MON_BYTES_HI: read_value = {16'd0, mon_bytes_hi_q};
      default: read_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------
  // Access sequencing

  // Both selects are checked against NUM_SLICES when written
  assign mon_slice_idx = SliceIdxW'(mon_slice_q);
  assign inject_slice_idx = SliceIdxW'(inject_slice_q);

  // Codeword bit of one granule to its bank row position
  function automatic logic [9:0] inject_row_bit(input logic [2:0] granule,
                                                input logic [6:0] cw_bit);
    if (32'(cw_bit) < KN_GRAN_W) begin
      return 10'(granule) * 10'(KN_GRAN_W) + 10'(cw_bit);
    end
    return 10'(KN_DATA_W) + 10'(granule) * 10'(KN_GRAN_CHK_W) + 10'(cw_bit) - 10'(KN_GRAN_W);
  endfunction

  assign stat_answer = (apb_state_q == APB_STAT_WAIT) && slice_csr_stat_valid_i[mon_slice_idx];
  assign stat_data   = slice_csr_stat_data_i[mon_slice_idx];

  always_comb begin
    unique case (stat_info_q.kind)
      KN_STAT_OCC, KN_STAT_STASH_OCC: stat_value = {16'd0, stat_data[15:0]};
      default: stat_value = stat_data[31:0];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= APB_IDLE;
      apb_pready_q <= 1'b0;
      apb_pslverr_q <= 1'b0;
      rsp_part_q <= 1'b0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE, APB_INIT_WAIT: begin
          if (eval) begin
            if (part_write) begin
              apb_state_q <= APB_PART_WRITE;
            end else if (stat_read) begin
              apb_state_q <= APB_STAT_WAIT;
            end else begin
              apb_state_q <= APB_RESPOND;
              apb_pready_q <= 1'b1;
              apb_pslverr_q <= access_err;
              rsp_part_q <= part_read;
            end
          end else if (apb_setup) begin
            apb_state_q <= APB_INIT_WAIT;
          end
        end
        APB_PART_WRITE: begin
          apb_state_q  <= APB_RESPOND;
          apb_pready_q <= 1'b1;
        end
        APB_STAT_WAIT: begin
          if (stat_answer) begin
            apb_state_q  <= APB_RESPOND;
            apb_pready_q <= 1'b1;
          end
        end
        APB_RESPOND: begin
          apb_state_q <= APB_IDLE;
          apb_pready_q <= 1'b0;
          apb_pslverr_q <= 1'b0;
          rsp_part_q <= 1'b0;
        end
        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_rdata_q <= '0;
    end else if (eval) begin
      rsp_rdata_q <= apb_pwrite_i ? '0 : read_value;
    end else if (stat_answer) begin
      rsp_rdata_q <= stat_value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eval) begin
      part_idx_q <= part_idx;
      part_field_q <= part_field;
      wdata_q <= apb_pwdata_i;
    end
  end

  // Partition entries read from the RAM appear in the cycle PREADY rises
  assign part_ram_rdata = kn_part_cfg_t'(part_ram_rdata_raw);

  always_comb begin
    unique case (part_field_q)
      KN_PART_FIELD_MASK:  part_read_value = {16'd0, part_ram_rdata.way_mask};
      KN_PART_FIELD_QUOTA: part_read_value = {part_ram_rdata.stash_quota, part_ram_rdata.quota};
      default: begin
        part_read_value = {
          part_ram_rdata.reg_en, 3'd0, part_ram_rdata.burst, 7'd0, part_ram_rdata.rate[8:0]
        };
      end
    endcase
  end

  assign apb_pready_o  = apb_pready_q;
  assign apb_pslverr_o = apb_pslverr_q;
  assign apb_prdata_o  = rsp_part_q ? part_read_value : rsp_rdata_q;

  // ---------------------------------------------------------------------
  // Partition table

  always_comb begin
    part_merged = part_ram_rdata;
    unique case (part_field_q)
      KN_PART_FIELD_MASK: part_merged.way_mask = wdata_q[15:0];
      KN_PART_FIELD_QUOTA: begin
        part_merged.quota = wdata_q[15:0];
        part_merged.stash_quota = wdata_q[31:16];
      end
      default: begin
        part_merged.rate   = KN_RATE_W'(wdata_q[8:0]);
        part_merged.burst  = wdata_q[27:16];
        part_merged.reg_en = wdata_q[31];
      end
    endcase
  end

  assign part_ram_we = part_init_busy_q || (apb_state_q == APB_PART_WRITE);
  assign part_ram_waddr = part_init_busy_q ? part_init_idx_q : part_idx_q;
  assign part_ram_wdata = part_init_busy_q ? PartReset : part_merged;

  kn_ram_1r1w #(
      .DEPTH(KN_PARTS),
      .WIDTH(PartRamW)
  ) u_part_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (part_ram_we),
      .waddr_i   (part_ram_waddr),
      .wdata_i   (part_ram_wdata),
      .re_i      (eval),
      .raddr_i   (part_idx),
      .rdata_o   (part_ram_rdata_raw)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_wr_q <= 1'b0;
    end else begin
      part_wr_q <= (apb_state_q == APB_PART_WRITE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_state_q == APB_PART_WRITE) begin
      part_wr_idx_q <= part_idx_q;
      part_wr_cfg_q <= part_merged;
    end
  end

  assign csr_slice_part_wr_o = part_wr_q;
  assign csr_slice_part_wr_idx_o = part_wr_idx_q;
  assign csr_slice_part_wr_cfg_o = part_wr_cfg_q;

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
        (wr_way_power && (apb_pwdata_i[KN_WAYS-1:0] == way_power_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(wr_irq_status ? apb_pwdata_i[KN_IRQ_W-1:0] : '0)) |
          irq_events;
      if (wr_irq_enable) begin
        irq_enable_q <= apb_pwdata_i[KN_IRQ_W-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------
  // ECC injection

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
    end else if (wr_inject) begin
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

  always_comb begin
    csr_slice_inject_o = '0;
    csr_slice_inject_o[inject_slice_idx] = inject_arm_q;
  end

  assign csr_slice_inject_cfg_o = inject_cfg_q;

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
      if (wr_maint_cmd) begin
        maint_op_q <= apb_pwdata_i[1:0];
        maint_scope_q <= apb_pwdata_i[3:2];
        maint_part_q <= apb_pwdata_i[13:8];
      end
      if (wr_base_lo) begin
        maint_base_lo_q <= apb_pwdata_i[31:6];
      end
      if (wr_base_hi) begin
        maint_base_hi_q <= apb_pwdata_i[15:0];
      end
      if (wr_size) begin
        maint_size_q <= apb_pwdata_i;
      end
    end
  end

  // The register OP encoding starts at 1 for clean
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q <= '0;
    end else if (maint_start) begin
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
      maint_start_q <= maint_start;
      maint_done_prev_q <= slice_csr_maint_done_i;
      if (maint_start) begin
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
      if (wr_scrub) begin
        scrub_en_q <= apb_pwdata_i[0];
        scrub_interval_q <= apb_pwdata_i[31:16];
      end
      if (wr_share) begin
        share_slots_q <= apb_pwdata_i[4:0];
      end
      if (wr_way_power) begin
        way_power_q <= apb_pwdata_i[KN_WAYS-1:0];
      end
      if (wr_mon_select) begin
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
    end else if (wr_way_power) begin
      power_busy_q <= (apb_pwdata_i[KN_WAYS-1:0] != way_power_q);
    end else if (power_match) begin
      power_busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Status bus

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_req_q <= '0;
      stat_info_q <= '0;
      mon_bytes_hi_q <= '0;
    end else begin
      stat_req_q <= '0;
      if (stat_read) begin
        stat_req_q[mon_slice_idx] <= 1'b1;
        stat_info_q.kind <= mon_kind;
        stat_info_q.part <= mon_part_q;
      end
      if (stat_answer && (stat_info_q.kind == KN_STAT_MEM_BYTES)) begin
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
      .log_pop_i            (wr_err_ctrl && apb_pwdata_i[0]),
      .log_overflow_clear_i (wr_log_status && apb_pwdata_i[0]),
      .count_clear_i        (wr_err_ctrl && apb_pwdata_i[1]),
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

endmodule
