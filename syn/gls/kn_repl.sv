// kn_repl under the gate-level reset check: three allocations counted for one
// partition and compared with its quota, then a victim choice among invalid
// ways of a mask
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  localparam int unsigned IdleCycles = 100;
  localparam int unsigned Allocations = 3;
  localparam logic [KN_PART_W-1:0] Part = KN_PART_W'(7);
  localparam logic [KN_WAYS-1:0] Mask = KN_WAYS'(16'h00F0);

  logic occ_inc;
  logic [KN_PART_W-1:0] part_t2;
  logic [KN_QUOTA_W-1:0] quota_t2;
  logic [KN_WAYS-1:0] mask_t3;
  logic [1:0] at_quota;
  logic above_quota;
  logic [KN_PARTS-1:0] stash_full;
  logic alloc;
  logic evict;
  logic [KN_WAY_W-1:0] way;
  logic stat_valid;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    occ_inc  = 1'b0;
    part_t2  = Part;
    quota_t2 = '0;
    mask_t3  = '0;
  end

  kn_repl u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .part_wr_i           (1'b0),
      .part_wr_idx_i       ('0),
      .part_wr_row_i       ('0),
      .part_wr_stash_quota_i('0),
      .part_rd_i           (1'b0),
      .part_rd_idx_i       (part_t2),
      .part_rd_row_t1_o    (),
      .quota_t2_i          (quota_t2),
      .pend_alloc_t2_i     ('0),
      .at_quota_t2_o       (at_quota),
      .above_quota_t2_o    (above_quota),
      .entry_t3_i          ('0),
      .entry_t4_i          ('0),
      .tag_we_t4_i         ('0),
      .way_off_t3_i        ('0),
      .rrip_t3_i           ('0),
      .rrip_we_t4_i        (1'b0),
      .rrip_t4_i           ('0),
      .part_t3_i           (Part),
      .way_mask_t3_i       (mask_t3),
      .alloc_ways_i        ('1),
      .pwr_down_i          ('0),
      .pending_t3_i        ('0),
      .at_quota_t3_i       (1'b0),
      .above_quota_t3_i    (1'b0),
      .need_clean_t3_i     (1'b0),
      .insert_rrpv_t3_i    ('0),
      .alloc_t3_o          (alloc),
      .evict_t3_o          (evict),
      .way_t3_o            (way),
      .rrip_t3_o           (),
      .stash_full_t3_o     (stash_full),
      .occ_inc_t4_i        (occ_inc),
      .occ_inc_part_t4_i   (Part),
      .occ_dec0_t4_i       (1'b0),
      .occ_dec0_part_t4_i  ('0),
      .occ_dec1_t4_i       (1'b0),
      .occ_dec1_part_t4_i  ('0),
      .stash_inc_t4_i      (1'b0),
      .stash_inc_part_t4_i ('0),
      .stash_dec0_t4_i     (1'b0),
      .stash_dec0_part_t4_i('0),
      .stash_dec1_t4_i     (1'b0),
      .stash_dec1_part_t4_i('0),
      .hit_t4_i            (1'b0),
      .miss_t4_i           (1'b0),
      .count_part_t4_i     ('0),
      .stat_req_i          (1'b0),
      .stat_req_info_i     ('0),
      .stat_valid_o        (stat_valid),
      .stat_data_o         ()
  );

  assign control_o = 1024'({
      at_quota, above_quota, stash_full, alloc, evict, way, stat_valid
  });

  task automatic expect_quota(input logic [KN_QUOTA_W-1:0] quota, input logic at,
                              input logic above);
    @(negedge clk_i);
    part_t2  = Part;
    quota_t2 = quota;
    #0.1;
    // Nothing is pending, so both outcomes of T3 give the same flag
    if (at_quota !== {2{at}} || above_quota !== above) begin
      $display("GLS ERROR: quota %0d gives at %b, above %b, expected %b, %b", quota, at_quota,
               above_quota, {2{at}}, above);
      errors_o++;
    end
  endtask

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (stat_valid !== 1'b0 || alloc !== 1'b0 || evict !== 1'b0) begin
      $display("GLS ERROR: stat valid %b, alloc %b, evict %b with an empty mask", stat_valid,
               alloc, evict);
      errors_o++;
    end

    // Occupancy of the partition
    repeat (Allocations) begin
      @(negedge clk_i) occ_inc = 1'b1;
    end
    @(negedge clk_i) occ_inc = 1'b0;
    repeat (2) @(posedge clk_i);
    expect_quota(KN_QUOTA_W'(Allocations), 1'b1, 1'b0);
    expect_quota(KN_QUOTA_W'(Allocations + 1), 1'b0, 1'b0);
    expect_quota(KN_QUOTA_W'(Allocations - 1), 1'b1, 1'b1);

    // The first invalid way of the mask
    @(negedge clk_i) mask_t3 = Mask;
    #0.1;
    if (alloc !== 1'b1 || evict !== 1'b0 || way !== KN_WAY_W'(4)) begin
      $display("GLS ERROR: mask %h gives alloc %b, evict %b, way %0d, expected way 4", Mask, alloc,
               evict, way);
      errors_o++;
    end
    @(negedge clk_i) mask_t3 = '0;
    $display("kn_repl: occupancy %0d counted, victim way %0d", Allocations, way);
    done_o = 1'b1;
  end

endmodule
