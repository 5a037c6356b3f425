// Partition table of the register block and its broadcast to the slices.
//
// After reset we write every entry of the table RAM with its reset value, one
// per cycle. An access reads the addressed entry in its decode cycle. A write
// merges its field into that entry in the next cycle, writes it back and
// broadcasts the whole entry to the slices in the cycle PREADY rises, with a
// flag that marks a write of the regulator field.
module kn_csr_part
  import kn_pkg::*;
  import kn_csr_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS
) (
    input logic clk_i,
    input logic rst_ni,

    output logic part_init_busy_o,

    // Access from the APB decode
    input  logic                 access_i,
    input  logic                 write_i,
    input  logic [KN_PART_W-1:0] part_idx_i,
    input  logic [          1:0] part_field_i,
    input  logic [         31:0] apb_pwdata_i,
    output logic [         31:0] read_value_o,

    // Broadcast to the slices
    output logic                         csr_slice_part_wr_o,
    output logic                         csr_slice_part_wr_reg_o,
    output logic         [KN_PART_W-1:0] csr_slice_part_wr_idx_o,
    output kn_part_cfg_t                 csr_slice_part_wr_cfg_o
);

  localparam int unsigned LinesPerSlice = NUM_SETS * KN_WAYS;
  localparam int unsigned PartRamW = $bits(kn_part_cfg_t);

  localparam kn_part_cfg_t PartReset = '{
      way_mask: '1,
      quota: KN_QUOTA_W'(LinesPerSlice),
      stash_quota: KN_QUOTA_W'(LinesPerSlice),
      reg_en: 1'b0,
      rate: KN_RATE_RESET,
      burst: KN_BURST_RESET
  };

  logic part_init_busy_q;
  logic [KN_PART_W-1:0] part_init_idx_q;
  logic [KN_PART_W-1:0] part_idx;
  logic [KN_PART_W-1:0] part_idx_q;
  logic [1:0] part_field_q;
  logic [31:0] wdata_q;

  logic part_ram_we;
  logic [KN_PART_W-1:0] part_ram_waddr;
  kn_part_cfg_t part_ram_wdata;
  kn_part_cfg_t part_ram_rdata;
  logic [PartRamW-1:0] part_ram_rdata_raw;
  kn_part_cfg_t part_merged;

  logic part_wr_q;
  logic part_wr_reg_q;
  logic [KN_PART_W-1:0] part_wr_idx_q;
  kn_part_cfg_t part_wr_cfg_q;

  // Reset walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_init_busy_q <= 1'b1;
      part_init_idx_q  <= '0;
    end else if (part_init_busy_q) begin
      part_init_idx_q  <= part_init_idx_q + 1'b1;
      part_init_busy_q <= (part_init_idx_q != KN_PART_W'(KN_PARTS - 1));
    end
  end

  assign part_init_busy_o = part_init_busy_q;

  assign part_idx = part_idx_i;

  always_ff @(posedge clk_i) begin
    if (access_i) begin
      part_idx_q <= part_idx;
      part_field_q <= part_field_i;
      wdata_q <= apb_pwdata_i;
    end
  end

  // Entries read from the RAM appear in the cycle PREADY rises
  assign part_ram_rdata = kn_part_cfg_t'(part_ram_rdata_raw);

  always_comb begin
    unique case (part_field_q)
      KN_PART_FIELD_MASK:  read_value_o = {16'd0, part_ram_rdata.way_mask};
      KN_PART_FIELD_QUOTA: read_value_o = {part_ram_rdata.stash_quota, part_ram_rdata.quota};
      default: begin
        read_value_o = {
          part_ram_rdata.reg_en, 3'd0, part_ram_rdata.burst, 7'd0, part_ram_rdata.rate[8:0]
        };
      end
    endcase
  end

  // Field merge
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

  // Table RAM
  assign part_ram_we = part_init_busy_q || write_i;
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
      .re_i      (access_i),
      .raddr_i   (part_idx),
      .rdata_o   (part_ram_rdata_raw)
  );

  // Broadcast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_wr_q <= 1'b0;
      part_wr_reg_q <= 1'b0;
    end else begin
      part_wr_q <= write_i;
      part_wr_reg_q <= write_i && (part_field_q == KN_PART_FIELD_REGULATOR);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      part_wr_idx_q <= part_idx_q;
      part_wr_cfg_q <= part_merged;
    end
  end

  assign csr_slice_part_wr_o = part_wr_q;
  assign csr_slice_part_wr_reg_o = part_wr_reg_q;
  assign csr_slice_part_wr_idx_o = part_wr_idx_q;
  assign csr_slice_part_wr_cfg_o = part_wr_cfg_q;

endmodule
