// Tag and RRIP arrays of the tag pipeline with their T1 and T2 stages. We
// read and check the sixteen ways in T1, forward the tag and RRIP writes of
// T4 to T6 that the RAMs do not show yet in T2, and write back in T4. The
// same write ports carry the reset initialization, the rewrite of a way that
// is powered up again, and the error injection.
module kn_tp_array
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned InitCycles = (NUM_SETS > KN_PARTS) ? NUM_SETS : KN_PARTS,
    localparam int unsigned InitW = $clog2(InitCycles)
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization after reset
    output logic             init_o,
    output logic [InitW-1:0] init_count_o,

    // Read in cycle P, T1 in P+1
    input logic             pick_i,
    input logic [SET_W-1:0] pick_set_i,

    // Sets of the operations in T1, T3, T4 and T5, line of T2
    input logic [    SET_W-1:0] set_t1_i,
    input logic                 t3_valid_i,
    input logic [    SET_W-1:0] set_t3_i,
    input logic                 t4_valid_i,
    input logic [    SET_W-1:0] set_t4_i,
    input logic                 t5_valid_i,
    input logic [    SET_W-1:0] set_t5_i,
    input logic [KN_LINE_W-1:0] line_t2_i,

    // Commit records of T4 to T6, of which only the tag and RRIP writes
    // are read
    /* verilator lint_off UNUSEDSIGNAL */
    input kn_tp_dec_t                 dec_t4_i,
    input kn_tp_entry_t [KN_WAYS-1:0] entry_t4_i,
    input kn_tp_dec_t                 dec_t5_i,
    input kn_tp_entry_t [KN_WAYS-1:0] entry_t5_i,
    input kn_tp_dec_t                 dec_t6_i,
    input kn_tp_entry_t [KN_WAYS-1:0] entry_t6_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Way lookups in T2
    output kn_tp_entry_t [     KN_WAYS-1:0] entry_t2_o,
    output kn_tp_copy_t  [     KN_WAYS-1:0] copy_t2_o,
    output logic         [     KN_WAYS-1:0] ce_t2_o,
    output logic         [     KN_WAYS-1:0] ue_t2_o,
    output logic         [     KN_WAYS-1:0] hit_t2_o,
    output logic         [KN_TP_RRIP_W-1:0] rrip_t2_o,

    // Way power and rewrite
    input  logic [KN_WAYS-1:0] pwr_down_i,
    input  logic [KN_WAYS-1:0] way_init_i,
    output logic [KN_WAYS-1:0] way_init_done_o,
    output logic [KN_WAYS-1:0] way_off_o,

    // Error injection into the next tag write
    input  logic       inject_i,
    input  kn_inject_t inject_cfg_i,
    output logic       inject_done_o
);

  localparam int unsigned TAG_W = KN_LINE_W - SET_W;
  localparam int unsigned CODE_W = TAG_W + KN_TP_STATE_W + kn_secded_pkg::secded_check_w(
      TAG_W + KN_TP_STATE_W
  );

  // Initialization of tags and partition table
  logic init_q;
  logic [InitW-1:0] init_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_count_q <= '0;
    end else if (init_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == InitW'(InitCycles - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_o = init_q;
  assign init_count_o = init_count_q;

  // Way rewrite walk
  logic [KN_WAYS-1:0] way_init_prev_q;
  logic [KN_WAYS-1:0] way_init_req_q;
  logic [KN_WAYS-1:0] way_busy_q;
  logic [KN_WAYS-1:0] way_busy_d;
  logic [KN_WAYS-1:0] way_cold_q;
  logic [KN_WAYS-1:0] way_cold_d;
  logic [SET_W-1:0] walk_set_q;
  logic walk_last;

  assign walk_last = walk_set_q == SET_W'(NUM_SETS - 1);

  always_comb begin
    way_busy_d = way_busy_q;
    if (way_busy_q == '0) begin
      way_busy_d = way_init_req_q;
    end else if (walk_last) begin
      way_busy_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_init_prev_q <= '0;
      way_init_req_q <= '0;
      way_busy_q <= '0;
      walk_set_q <= '0;
    end else begin
      way_init_prev_q <= way_init_i;
      way_busy_q <= way_busy_d;
      if (way_busy_q == '0) begin
        way_init_req_q <= way_init_i & ~way_init_prev_q;
        walk_set_q <= '0;
      end else begin
        way_init_req_q <= way_init_req_q | (way_init_i & ~way_init_prev_q);
        walk_set_q <= walk_set_q + 1'b1;
      end
    end
  end

  assign way_init_done_o = walk_last ? way_busy_q : '0;

  // A way that was powered down stays out of lookups until its walk has
  // rewritten every set, because its RAM contents are lost. It stays off one
  // cycle past the walk, because a read issued with the last walk write gets
  // that set's lost contents.
  logic [KN_WAYS-1:0] way_init_done_q;

  assign way_cold_d = (way_cold_q & ~way_init_done_q) | pwr_down_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_init_done_q <= '0;
      way_cold_q <= '0;
    end else begin
      way_init_done_q <= way_init_done_o;
      way_cold_q <= way_cold_d;
    end
  end

  // The tag RAMs are gated one cycle after the power-down mask, so that the
  // way-off vector can be a register and still cover them in every cycle.
  // The data RAMs follow the mask itself, so a way stays visible to lookups
  // for one cycle after its data RAMs are off. Its flush has left no valid
  // tag in it by then.
  logic [KN_WAYS-1:0] tag_pwr_down_q;
  logic [KN_WAYS-1:0] way_off_d;
  logic [KN_WAYS-1:0] way_off_q;

  assign way_off_d = pwr_down_i | way_busy_d | way_cold_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_pwr_down_q <= '0;
      way_off_q <= '0;
    end else begin
      tag_pwr_down_q <= pwr_down_i;
      way_off_q <= way_off_d;
    end
  end

  assign way_off_o = way_off_q;

  // T4 writes with initialization, rewrite and injection
  logic [KN_WAYS-1:0] tag_we;
  logic [KN_WAYS-1:0][SET_W-1:0] tag_wset;
  kn_tp_entry_t [KN_WAYS-1:0] tag_wentry;
  logic [KN_WAYS-1:0][CODE_W-1:0] tag_wflip;
  logic rrip_we;
  logic [SET_W-1:0] rrip_wset;
  logic [KN_TP_RRIP_W-1:0] rrip_wdata;

  logic [KN_WAYS-1:0] pipe_we;
  logic [KN_WAYS-1:0] inject_way;
  logic [CODE_W-1:0] inject_flip;
  logic inject_now;
  logic inject_double;
  logic [9:0] inject_bit0;
  logic [9:0] inject_bit1;

  assign pipe_we = dec_t4_i.tag_we & ~way_off_q;
  assign inject_way = pipe_we & ~(pipe_we - 1'b1);

  kn_inject_arm #(
      .TAG(1'b1)
  ) u_inject (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (inject_i),
      .cfg_i       (inject_cfg_i),
      .write_i     ((pipe_we != '0) && !init_q),
      .fire_o      (inject_now),
      .double_bit_o(inject_double),
      .bit0_o      (inject_bit0),
      .bit1_o      (inject_bit1)
  );

  always_comb begin
    inject_flip = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      inject_flip[index] = (10'(index) == inject_bit0)
          || (inject_double && (10'(index) == inject_bit1));
    end
  end

  assign inject_done_o = inject_now;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      tag_we[way] = init_q || way_busy_q[way] || pipe_we[way];
      tag_wset[way] = init_q ? SET_W'(init_count_q) : (way_busy_q[way] ? walk_set_q : set_t4_i);
      tag_wentry[way] = (init_q || way_busy_q[way]) ? '0 : entry_t4_i[way];
      tag_wflip[way] = (inject_now && inject_way[way]) ? inject_flip : '0;
    end
    rrip_we = init_q || dec_t4_i.rrip_we;
    rrip_wset = init_q ? SET_W'(init_count_q) : set_t4_i;
    rrip_wdata = init_q ? '1 : dec_t4_i.rrip;
  end

  // T1: tag and RRIP reads
  kn_tp_entry_t [KN_WAYS-1:0] ram_entry_t1;
  kn_tp_copy_t [KN_WAYS-1:0] ram_copy_t1;
  logic [KN_WAYS-1:0] ram_ce_t1;
  logic [KN_WAYS-1:0] ram_ue_t1;
  logic [KN_TP_RRIP_W-1:0] rrip_t1;

  kn_tag_ram #(
      .NUM_SETS(NUM_SETS)
  ) u_tag_ram (
      .clk_i     (clk_i),
      .pwr_down_i(tag_pwr_down_q),
      .rd_en_i   (pick_i),
      .rd_set_i  (pick_set_i),
      .rd_entry_o(ram_entry_t1),
      .rd_copy_o (ram_copy_t1),
      .rd_ce_o   (ram_ce_t1),
      .rd_ue_o   (ram_ue_t1),
      .wr_en_i   (tag_we),
      .wr_set_i  (tag_wset),
      .wr_entry_i(tag_wentry),
      .wr_flip_i (tag_wflip)
  );

  kn_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(KN_TP_RRIP_W)
  ) u_rrip_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (rrip_we),
      .waddr_i   (rrip_wset),
      .wdata_i   (rrip_wdata),
      .re_i      (pick_i),
      .raddr_i   (pick_set_i),
      .rdata_o   (rrip_t1)
  );

  // T1 to T2: checked ways with the ways that are off blanked, and the set
  // compares for forwarding. The error flags are settled here for the ways
  // that are off in T1 or T2 and for the tag writes forwarded from T5 and T6,
  // whose records are in T4 and T5 now, which leaves only the T4 forward for
  // T2. That one gets a flag per way with an error, so that the flags in T2
  // are one gate from flops.
  logic [KN_WAYS-1:0] off_t1;
  logic fwd4_t1;
  logic fwd5_t1;
  logic fwd6_t1;
  logic [KN_WAYS-1:0] fwd_clear_t1;

  assign off_t1 = way_off_q | way_off_d;
  assign fwd4_t1 = t3_valid_i && (set_t3_i == set_t1_i);
  assign fwd5_t1 = t4_valid_i && (set_t4_i == set_t1_i);
  assign fwd6_t1 = t5_valid_i && (set_t5_i == set_t1_i);
  assign fwd_clear_t1 = (fwd5_t1 ? dec_t4_i.tag_we : '0) | (fwd6_t1 ? dec_t5_i.tag_we : '0);

  kn_tp_entry_t [KN_WAYS-1:0] entry_t2_q;
  kn_tp_copy_t [KN_WAYS-1:0] copy_t2_q;
  logic [KN_WAYS-1:0] ce_t2_q;
  logic [KN_WAYS-1:0] ue_t2_q;
  logic [KN_WAYS-1:0] fwd4_err_t2_q;
  logic [KN_TP_RRIP_W-1:0] rrip_t2_q;
  logic fwd4_t2_q, fwd5_t2_q, fwd6_t2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry_t2_q[way] <= way_off_q[way] ? '0 : ram_entry_t1[way];
      ce_t2_q[way] <= ram_ce_t1[way] && !off_t1[way] && !fwd_clear_t1[way];
      ue_t2_q[way] <= ram_ue_t1[way] && !off_t1[way] && !fwd_clear_t1[way];
      fwd4_err_t2_q[way] <= fwd4_t1 && (ram_ce_t1[way] || ram_ue_t1[way]);
    end
    copy_t2_q <= ram_copy_t1;
    rrip_t2_q <= rrip_t1;
    fwd4_t2_q <= fwd4_t1;
    fwd5_t2_q <= fwd5_t1;
    fwd6_t2_q <= fwd6_t1;
  end

  // T2: forwarding of the tag and RRIP writes not yet visible in the RAMs
  kn_tp_entry_t [KN_WAYS-1:0] entry_t2;
  logic [KN_WAYS-1:0] ce_t2;
  logic [KN_WAYS-1:0] ue_t2;
  logic [KN_WAYS-1:0] hit_t2;
  logic [KN_TP_RRIP_W-1:0] rrip_t2;
  logic [KN_LINE_W-1:0] tag_t2;

  assign tag_t2 = line_t2_i >> SET_W;

  always_comb begin
    for (int unsigned way = 0; way < KN_WAYS; way++) begin
      entry_t2[way] = entry_t2_q[way];
      ce_t2[way] = ce_t2_q[way];
      ue_t2[way] = ue_t2_q[way];
      if (fwd4_t2_q && dec_t4_i.tag_we[way]) begin
        entry_t2[way] = entry_t4_i[way];
      end else if (fwd5_t2_q && dec_t5_i.tag_we[way]) begin
        entry_t2[way] = entry_t5_i[way];
      end else if (fwd6_t2_q && dec_t6_i.tag_we[way]) begin
        entry_t2[way] = entry_t6_i[way];
      end
      if (fwd4_err_t2_q[way] && dec_t4_i.tag_we[way]) begin
        ce_t2[way] = 1'b0;
        ue_t2[way] = 1'b0;
      end
      if (way_off_q[way]) begin
        entry_t2[way] = '0;
      end
      hit_t2[way] = entry_t2[way].valid && !ue_t2[way] && (entry_t2[way].tag == tag_t2);
    end
    if (fwd4_t2_q && dec_t4_i.rrip_we) begin
      rrip_t2 = dec_t4_i.rrip;
    end else if (fwd5_t2_q && dec_t5_i.rrip_we) begin
      rrip_t2 = dec_t5_i.rrip;
    end else if (fwd6_t2_q && dec_t6_i.rrip_we) begin
      rrip_t2 = dec_t6_i.rrip;
    end else begin
      rrip_t2 = rrip_t2_q;
    end
  end

  assign entry_t2_o = entry_t2;

  // A copy is read only for a way whose uncorrectable flag survived the
  // blanking and the forwarding above, so the copies need neither
  assign copy_t2_o = copy_t2_q;

  assign ce_t2_o = ce_t2;
  assign ue_t2_o = ue_t2;
  assign hit_t2_o = hit_t2;
  assign rrip_t2_o = rrip_t2;

endmodule
