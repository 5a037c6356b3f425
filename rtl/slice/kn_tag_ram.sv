// Sixteen tag way RAMs under SECDED. Writes are encoded here, with optional
// bit flips for error injection, and every way read is checked and corrected
// in the read cycle (T1). Each RAM word also holds a copy of the entry's
// valid, stash and partition under a code of its own, so that a way whose
// entry is uncorrectable can still be taken off the right counters.
module kn_tag_ram
  import kn_pkg::*;
  import kn_tagpipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned TAG_W = KN_LINE_W - SET_W,
    localparam int unsigned DATA_W = TAG_W + KN_TP_STATE_W,
    localparam int unsigned CHECK_W = kn_secded_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W = DATA_W + CHECK_W,
    localparam int unsigned COPY_CHECK_W = kn_secded_pkg::secded_check_w(KN_TP_COPY_W),
    localparam int unsigned WORD_W = CODE_W + KN_TP_COPY_W + COPY_CHECK_W
) (
    input logic clk_i,

    input logic [KN_WAYS-1:0] pwr_down_i,

    // Read in cycle P, data in T1
    input  logic                       rd_en_i,
    input  logic         [  SET_W-1:0] rd_set_i,
    output kn_tp_entry_t [KN_WAYS-1:0] rd_entry_o,
    output kn_tp_copy_t  [KN_WAYS-1:0] rd_copy_o,
    output logic         [KN_WAYS-1:0] rd_ce_o,
    output logic         [KN_WAYS-1:0] rd_ue_o,

    // Writes, one set per way
    input logic         [KN_WAYS-1:0]             wr_en_i,
    input logic         [KN_WAYS-1:0][ SET_W-1:0] wr_set_i,
    input kn_tp_entry_t [KN_WAYS-1:0]             wr_entry_i,
    input logic         [KN_WAYS-1:0][CODE_W-1:0] wr_flip_i
);

  for (genvar way = 0; way < KN_WAYS; way++) begin : g_way
    logic [DATA_W-1:0] wr_data;
    logic [CHECK_W-1:0] wr_check;
    logic [CODE_W-1:0] wr_code;
    logic [KN_TP_COPY_W-1:0] wr_copy;
    logic [COPY_CHECK_W-1:0] wr_copy_check;
    logic [WORD_W-1:0] rd_word;
    logic [DATA_W-1:0] rd_data;
    logic [KN_TP_COPY_W-1:0] rd_copy;
    logic single;
    logic double;
    logic copy_single;
    logic copy_double;
    // The syndromes are not needed, the decoder flags say it all
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CHECK_W-1:0] syndrome;
    logic [COPY_CHECK_W-1:0] copy_syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    // Encode the entry and its copy. Injected flips reach the entry's
    // codeword only.
    assign wr_data = DATA_W'(wr_entry_i[way]);
    assign wr_copy = {wr_entry_i[way].part, wr_entry_i[way].stash, wr_entry_i[way].valid};

    kn_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i (wr_data),
        .check_o(wr_check)
    );

    kn_secded_enc #(
        .DATA_W(KN_TP_COPY_W)
    ) u_copy_enc (
        .data_i (wr_copy),
        .check_o(wr_copy_check)
    );

    assign wr_code = {wr_check, wr_data} ^ wr_flip_i[way];

    kn_ram_1r1w #(
        .DEPTH(NUM_SETS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i     (clk_i),
        .pwr_down_i(pwr_down_i[way]),
        .we_i      (wr_en_i[way]),
        .waddr_i   (wr_set_i[way]),
        .wdata_i   ({wr_copy_check, wr_copy, wr_code}),
        .re_i      (rd_en_i),
        .raddr_i   (rd_set_i),
        .rdata_o   (rd_word)
    );

    // Check and correct both codewords side by side
    kn_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .data_i    (rd_word[DATA_W-1:0]),
        .check_i   (rd_word[CODE_W-1:DATA_W]),
        .data_o    (rd_data),
        .single_o  (single),
        .double_o  (double),
        .syndrome_o(syndrome)
    );

    kn_secded_dec #(
        .DATA_W(KN_TP_COPY_W)
    ) u_copy_dec (
        .data_i    (rd_word[CODE_W+:KN_TP_COPY_W]),
        .check_i   (rd_word[WORD_W-1-:COPY_CHECK_W]),
        .data_o    (rd_copy),
        .single_o  (copy_single),
        .double_o  (copy_double),
        .syndrome_o(copy_syndrome)
    );

    always_comb begin
      rd_entry_o[way] = '0;
      rd_entry_o[way].valid = rd_data[0];
      rd_entry_o[way].dirty = rd_data[1];
      rd_entry_o[way].stash = rd_data[2];
      rd_entry_o[way].part = rd_data[3+:KN_PART_W];
      rd_entry_o[way].tag[TAG_W-1:0] = rd_data[KN_TP_STATE_W+:TAG_W];
    end

    // A copy that is uncorrectable itself reads as invalid, so a way lost
    // with both codewords uncorrectable lowers no counter. An error in the
    // copy of a sound entry counts as a corrected error of the entry, whose
    // write-back renews the copy.
    always_comb begin
      rd_copy_o[way] = kn_tp_copy_t'(rd_copy);
      rd_copy_o[way].valid = rd_copy[0] && !copy_double;
    end

    assign rd_ce_o[way] = single || ((copy_single || copy_double) && !double);
    assign rd_ue_o[way] = double;
  end

endmodule
