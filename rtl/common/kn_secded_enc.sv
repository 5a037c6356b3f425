// SECDED encoder; the code is described in kn_secded_pkg.
module kn_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = kn_secded_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  typedef logic [DATA_W-1:0] row_t;
  typedef row_t [CHECK_W-1:0] matrix_t;

  // Parity-check rows over the data bits
  function automatic matrix_t parity_rows();
    matrix_t rows = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      logic [kn_secded_pkg::MaxCheckW-1:0] column;
      column = kn_secded_pkg::secded_column(CHECK_W, bit_index);
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        rows[row][bit_index] = column[row];
      end
    end
    return rows;
  endfunction

  localparam matrix_t ParityRows = parity_rows();

  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check_o[row] = ^(data_i & ParityRows[row]);
    end
  end

endmodule
