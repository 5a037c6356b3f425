// Encoder and decoder side by side for the SECDED unit test.
module kn_secded_tb #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = kn_secded_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] enc_data_i,
    output logic [CHECK_W-1:0] enc_check_o,
    input  logic [ DATA_W-1:0] dec_data_i,
    input  logic [CHECK_W-1:0] dec_check_i,
    output logic [ DATA_W-1:0] dec_data_o,
    output logic               dec_single_o,
    output logic               dec_double_o,
    output logic [CHECK_W-1:0] dec_syndrome_o
);

  kn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (enc_data_i),
      .check_o(enc_check_o)
  );

  kn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_i    (dec_data_i),
      .check_i   (dec_check_i),
      .data_o    (dec_data_o),
      .single_o  (dec_single_o),
      .double_o  (dec_double_o),
      .syndrome_o(dec_syndrome_o)
  );

endmodule
