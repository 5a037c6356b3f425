// APB4 register block: identification, partition table, commands, error
// log, interrupts and monitor reads.
//
// The APB decode (kn_csr_apb) checks and sequences every access, the register
// file (kn_csr_regs) holds the plain registers, the commands towards the
// slices and the error log, and kn_csr_part keeps the partition table and
// broadcasts every change of it to the slices.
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
    // An access is taken on PSEL and answered from a state of our own, so
    // PENABLE is read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        apb_penable_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic                          csr_slice_part_wr_reg_o,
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

  // Access decode to the register file and the partition table
  logic init_done;
  logic part_init_busy;
  kn_csr_reg_e reg_sel;
  kn_stat_kind_e mon_kind;
  kn_csr_wr_t wr;
  logic inject_withdraw;
  logic [31:0] read_value;
  logic part_access;
  logic part_write;
  logic [31:0] part_read_value;
  logic stat_read;
  logic stat_wait;
  logic stat_answer;
  logic [31:0] stat_value;

  // Register state for the write checks
  logic maint_busy;
  logic power_busy;
  logic [31:0] maint_size;
  logic [KN_LINE_W-1:0] maint_base;
  logic inject_armed;

  kn_csr_apb #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS)
  ) u_apb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .apb_psel_i           (apb_psel_i),
      .apb_paddr_i          (apb_paddr_i),
      .apb_pwrite_i         (apb_pwrite_i),
      .apb_pwdata_i         (apb_pwdata_i),
      .apb_pstrb_i          (apb_pstrb_i),
      .apb_prdata_o         (apb_prdata_o),
      .apb_pready_o         (apb_pready_o),
      .apb_pslverr_o        (apb_pslverr_o),
      .part_init_busy_i     (part_init_busy),
      .slice_csr_init_done_i(slice_csr_init_done_i),
      .init_done_o          (init_done),
      .maint_busy_i         (maint_busy),
      .power_busy_i         (power_busy),
      .maint_size_i         (maint_size),
      .maint_base_i         (maint_base),
      .inject_armed_i       (inject_armed),
      .reg_sel_o            (reg_sel),
      .mon_kind_o           (mon_kind),
      .wr_o                 (wr),
      .inject_withdraw_o    (inject_withdraw),
      .read_value_i         (read_value),
      .part_access_o        (part_access),
      .part_write_o         (part_write),
      .part_read_value_i    (part_read_value),
      .stat_read_o          (stat_read),
      .stat_wait_o          (stat_wait),
      .stat_answer_i        (stat_answer),
      .stat_value_i         (stat_value)
  );

  kn_csr_regs #(
      .NUM_PORTS     (NUM_PORTS),
      .NUM_CORE_PORTS(NUM_CORE_PORTS),
      .NUM_SLICES    (NUM_SLICES),
      .NUM_SETS      (NUM_SETS)
  ) u_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .reg_sel_i                (reg_sel),
      .mon_kind_i               (mon_kind),
      .reg_index_i              (apb_paddr_i[4:2]),
      .apb_pwdata_i             (apb_pwdata_i),
      .wr_i                     (wr),
      .inject_withdraw_i        (inject_withdraw),
      .stat_read_i              (stat_read),
      .stat_wait_i              (stat_wait),
      .init_done_i              (init_done),
      .read_value_o             (read_value),
      .stat_answer_o            (stat_answer),
      .stat_value_o             (stat_value),
      .maint_busy_o             (maint_busy),
      .power_busy_o             (power_busy),
      .maint_size_o             (maint_size),
      .maint_base_o             (maint_base),
      .inject_armed_o           (inject_armed),
      .irq_o                    (irq_o),
      .csr_slice_cfg_o          (csr_slice_cfg_o),
      .csr_slice_maint_start_o  (csr_slice_maint_start_o),
      .csr_slice_maint_cmd_o    (csr_slice_maint_cmd_o),
      .slice_csr_maint_done_i   (slice_csr_maint_done_i),
      .slice_csr_way_power_i    (slice_csr_way_power_i),
      .csr_slice_inject_o       (csr_slice_inject_o),
      .csr_slice_inject_cfg_o   (csr_slice_inject_cfg_o),
      .slice_csr_inject_done_i  (slice_csr_inject_done_i),
      .csr_slice_stat_req_o     (csr_slice_stat_req_o),
      .csr_slice_stat_req_info_o(csr_slice_stat_req_info_o),
      .slice_csr_stat_valid_i   (slice_csr_stat_valid_i),
      .slice_csr_stat_data_i    (slice_csr_stat_data_i),
      .slice_csr_err_valid_i    (slice_csr_err_valid_i),
      .slice_csr_err_i          (slice_csr_err_i),
      .csr_slice_err_ready_o    (csr_slice_err_ready_o)
  );

  // Partition entry in PADDR[9:4], field in PADDR[3:2]
  kn_csr_part #(
      .NUM_SETS(NUM_SETS)
  ) u_part (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .part_init_busy_o       (part_init_busy),
      .access_i               (part_access),
      .write_i                (part_write),
      .part_idx_i             (apb_paddr_i[9:4]),
      .part_field_i           (apb_paddr_i[3:2]),
      .apb_pwdata_i           (apb_pwdata_i),
      .read_value_o           (part_read_value),
      .csr_slice_part_wr_o    (csr_slice_part_wr_o),
      .csr_slice_part_wr_reg_o(csr_slice_part_wr_reg_o),
      .csr_slice_part_wr_idx_o(csr_slice_part_wr_idx_o),
      .csr_slice_part_wr_cfg_o(csr_slice_part_wr_cfg_o)
  );

endmodule
