// Row decoder: SECDED check and correction of every 64-bit granule
module kn_data_row_dec
  import kn_pkg::*;
(
    input  logic [ KN_ROW_W-1:0] row_i,
    output logic [KN_DATA_W-1:0] data_o,
    output logic [ KN_GRANS-1:0] single_o,
    output logic [ KN_GRANS-1:0] double_o
);

  logic [KN_GRANS-1:0][KN_GRAN_CHK_W-1:0] check;

  assign check = row_i[KN_ROW_W-1:KN_DATA_W];

  // The syndrome itself is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar g = 0; g < KN_GRANS; g++) begin : g_gran
    kn_secded_dec #(
        .DATA_W(KN_GRAN_W)
    ) u_dec (
        .data_i    (row_i[g*KN_GRAN_W+:KN_GRAN_W]),
        .check_i   (check[g]),
        .data_o    (data_o[g*KN_GRAN_W+:KN_GRAN_W]),
        .single_o  (single_o[g]),
        .double_o  (double_o[g]),
        .syndrome_o()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
