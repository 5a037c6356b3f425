// Row encoder: SECDED check byte per 64-bit granule, optionally poisoned
module kn_data_row_enc
  import kn_pkg::*;
  import kn_data_pkg::*;
(
    input  logic [KN_DATA_W-1:0] data_i,
    input  logic [ KN_GRANS-1:0] poison_i,
    output logic [ KN_ROW_W-1:0] row_o
);

  logic [KN_GRANS-1:0][KN_GRAN_CHK_W-1:0] check;

  for (genvar g = 0; g < KN_GRANS; g++) begin : g_gran
    logic [KN_GRAN_CHK_W-1:0] fresh;

    kn_secded_enc #(
        .DATA_W(KN_GRAN_W)
    ) u_enc (
        .data_i (data_i[g*KN_GRAN_W+:KN_GRAN_W]),
        .check_o(fresh)
    );

    assign check[g] = poison_i[g] ? (fresh ^ KN_POISON_SYNDROME) : fresh;
  end

  assign row_o = {check, data_i};

endmodule
