// APB4 access decode and sequencing of the register block.
//
// Every access is decoded once, in its setup cycle or, while the slices are
// still initializing, in the first cycle after they are done. An access whose
// setup phase came while we were still in reset is decoded in its access
// phase. Plain registers answer with no wait state from response flops. A
// partition-table write takes one wait state for its read-merge-write, a
// monitor read waits for the slice, and a write to ECC_INJECT while a flip is
// armed waits while the armed request is withdrawn from the slices.
module kn_csr_apb
  import kn_pkg::*;
  import kn_csr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES,
    parameter int unsigned NUM_SETS   = KN_NUM_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic        apb_psel_i,
    input  logic [15:0] apb_paddr_i,
    input  logic        apb_pwrite_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,

    // Initialization
    input  logic                  part_init_busy_i,
    input  logic [NUM_SLICES-1:0] slice_csr_init_done_i,
    output logic                  init_done_o,

    // Register state that decides whether a write is legal
    input logic                 maint_busy_i,
    input logic                 power_busy_i,
    input logic [         31:0] maint_size_i,
    input logic [KN_LINE_W-1:0] maint_base_i,
    input logic                 inject_armed_i,

    // Register file
    output kn_csr_reg_e          reg_sel_o,
    output kn_stat_kind_e        mon_kind_o,
    output kn_csr_wr_t           wr_o,
    output logic                 inject_withdraw_o,
    input  logic          [31:0] read_value_i,

    // Partition table
    output logic        part_access_o,
    output logic        part_write_o,
    input  logic [31:0] part_read_value_i,

    // Monitor reads
    output logic        stat_read_o,
    output logic        stat_wait_o,
    input  logic        stat_answer_i,
    input  logic [31:0] stat_value_i
);

  localparam int unsigned SetBits = $clog2(NUM_SETS);
  localparam int unsigned LinesPerSlice = NUM_SETS * KN_WAYS;
  localparam int unsigned TagW = KN_LINE_W - SetBits;
  localparam int unsigned TagCwW = KN_TAG_STATE_W + TagW + KN_TAG_CHK_W;
  localparam logic [KN_QUOTA_W:0] QuotaMax = (KN_QUOTA_W + 1)'(LinesPerSlice);
  localparam int unsigned WithdrawW = $clog2(KN_INJECT_WITHDRAW_CYCLES);

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_PART_WRITE,
    APB_STAT_WAIT,
    APB_INJECT_WAIT,
    APB_RESPOND
  } apb_state_e;

  logic init_done_q;

  // Access decode
  apb_state_e apb_state_q;
  logic eval;
  kn_csr_reg_e reg_sel;
  kn_stat_kind_e mon_kind;
  logic reg_read_only;
  logic reg_bad_value;
  logic access_err;
  logic write_ok;
  logic [1:0] part_field;
  logic [KN_LINE_W:0] maint_range_end;

  // Write strobes
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_log_status;
  logic wr_err_ctrl;
  logic wr_inject;
  logic wr_inject_now;
  logic inject_replace;
  logic inject_withdraw_done;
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

  // Response
  logic apb_pready_q;
  logic apb_pslverr_q;
  logic [31:0] rsp_rdata_q;
  logic rsp_part_q;
  logic [WithdrawW-1:0] withdraw_count_q;

  // ---------------------------------------------------------------------
  // Initialization: our own table copy, then every slice

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= !part_init_busy_i && (&slice_csr_init_done_i);
    end
  end

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------
  // Address decode

  // Taken on PSEL alone, so an access held over initialization waits in IDLE.
  // PENABLE is already high in IDLE only for an access whose setup phase came
  // while the reset synchronizer still held us in reset.
  assign eval = init_done_q && (apb_state_q == APB_IDLE) && apb_psel_i;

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
        // One count per slice, so the partition rides along unused
        KN_REG_MON_REPLAY_BACKSTOP: begin
          reg_sel  = REG_MON_STAT;
          mon_kind = KN_STAT_SLICE;
        end
        default: begin
          if ((apb_paddr_i >= KN_REG_ERR_CNT_FIRST) && (apb_paddr_i <= KN_REG_ERR_CNT_LAST) &&
              (apb_paddr_i[1:0] == 2'b00)) begin
            reg_sel = REG_ERR_CNT;
          end
        end
      endcase
    end
  end

  assign reg_sel_o  = reg_sel;
  assign mon_kind_o = mon_kind;

  always_comb begin
    unique case (reg_sel)
      REG_ID, REG_VERSION, REG_CONFIG, REG_STATUS, REG_ERR_CNT, REG_LOG_INFO, REG_LOG_ADDR_LO,
      REG_LOG_ADDR_HI, REG_MON_STAT, REG_MON_BYTES_HI:
      reg_read_only = 1'b1;
      default: reg_read_only = 1'b0;
    endcase
  end

  // Illegal values of a write
  assign maint_range_end = {1'b0, maint_base_i} + (KN_LINE_W + 1)'(maint_size_i);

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
          reg_bad_value = maint_busy_i || (op_field == 2'd0) || (scope_field == 2'd3) ||
              ((scope_field == 2'd0) && ((maint_size_i == '0) ||
                                         (maint_range_end > (KN_LINE_W + 1)'(1) << KN_LINE_W)));
        end
      end
      REG_SCRUB_CTRL: reg_bad_value = (apb_pwdata_i[31:16] == '0);
      REG_INTERNAL_SHARE:
      reg_bad_value = (apb_pwdata_i[4:0] == '0) || (apb_pwdata_i[4:0] > KN_SHARE_SLOTS_MAX);
      REG_WAY_POWER: reg_bad_value = power_busy_i;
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
  assign wr_inject_now = write_ok && (reg_sel == REG_ECC_INJECT);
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

  // A slice may be applying the armed flip while this write arrives, and its
  // done pulse can still be on the way. We drop the request for four cycles
  // first, so that pulse is counted for the old request and the slice sees
  // the new one as a fresh request. This assumes that a slice applies no flip
  // once its request has been low for a cycle and reports a flip within two
  // cycles. PWDATA is held by the master meanwhile.
  assign inject_replace = wr_inject_now && inject_armed_i;
  assign inject_withdraw_done = (apb_state_q == APB_INJECT_WAIT) && (withdraw_count_q == '0);
  assign wr_inject = (wr_inject_now && !inject_armed_i) || inject_withdraw_done;

  assign wr_o = '{
          irq_status: wr_irq_status,
          irq_enable: wr_irq_enable,
          log_status: wr_log_status,
          err_ctrl: wr_err_ctrl,
          inject: wr_inject,
          maint_cmd: wr_maint_cmd,
          maint_start: maint_start,
          base_lo: wr_base_lo,
          base_hi: wr_base_hi,
          size: wr_size,
          scrub: wr_scrub,
          share: wr_share,
          way_power: wr_way_power,
          mon_select: wr_mon_select
      };

  assign inject_withdraw_o = (apb_state_q == APB_INJECT_WAIT);
  assign part_access_o = eval;
  assign part_write_o = (apb_state_q == APB_PART_WRITE);
  assign stat_read_o = stat_read;
  assign stat_wait_o = (apb_state_q == APB_STAT_WAIT);

  // ---------------------------------------------------------------------
  // Access sequencing

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= APB_IDLE;
      apb_pready_q <= 1'b0;
      apb_pslverr_q <= 1'b0;
      rsp_part_q <= 1'b0;
      withdraw_count_q <= '0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (eval) begin
            if (part_write) begin
              apb_state_q <= APB_PART_WRITE;
            end else if (stat_read) begin
              apb_state_q <= APB_STAT_WAIT;
            end else if (inject_replace) begin
              apb_state_q <= APB_INJECT_WAIT;
              withdraw_count_q <= WithdrawW'(KN_INJECT_WITHDRAW_CYCLES - 1);
            end else begin
              apb_state_q <= APB_RESPOND;
              apb_pready_q <= 1'b1;
              apb_pslverr_q <= access_err;
              rsp_part_q <= part_read;
            end
          end
        end
        APB_PART_WRITE: begin
          apb_state_q  <= APB_RESPOND;
          apb_pready_q <= 1'b1;
        end
        APB_STAT_WAIT: begin
          if (stat_answer_i) begin
            apb_state_q  <= APB_RESPOND;
            apb_pready_q <= 1'b1;
          end
        end
        APB_INJECT_WAIT: begin
          if (inject_withdraw_done) begin
            apb_state_q  <= APB_RESPOND;
            apb_pready_q <= 1'b1;
          end else begin
            withdraw_count_q <= withdraw_count_q - 1'b1;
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
      rsp_rdata_q <= apb_pwrite_i ? '0 : read_value_i;
    end else if (stat_answer_i) begin
      rsp_rdata_q <= stat_value_i;
    end
  end

  assign apb_pready_o  = apb_pready_q;
  assign apb_pslverr_o = apb_pslverr_q;
  assign apb_prdata_o  = rsp_part_q ? part_read_value_i : rsp_rdata_q;

endmodule
