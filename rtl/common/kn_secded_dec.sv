// SECDED decoder: corrects one flipped bit and detects two.
//
// The syndrome is the recomputed check XORed with the stored check. A syndrome
// of odd weight that equals a data column flips that bit, one of weight one
// points at a check bit, and any other nonzero syndrome (even weight, or odd
// weight that matches no column) is reported as uncorrectable on double_o.
module kn_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = kn_secded_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               single_o,
    output logic               double_o,
    output logic [CHECK_W-1:0] syndrome_o
);

  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;

  function automatic columns_t data_columns();
    columns_t columns;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      columns[bit_index] = CHECK_W'(kn_secded_pkg::secded_column(CHECK_W, bit_index));
    end
    return columns;
  endfunction

  localparam columns_t DataColumns = data_columns();

  logic [CHECK_W-1:0] check_computed;
  logic [ DATA_W-1:0] flip;
  logic               syndrome_nonzero;
  logic               syndrome_odd;
  logic               check_bit_error;

  kn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_computed)
  );

  assign syndrome_o = check_computed ^ check_i;

  // Bit to correct
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome_o == DataColumns[bit_index]);
    end
  end

  assign syndrome_nonzero = (syndrome_o != '0);
  assign syndrome_odd = ^syndrome_o;
  assign check_bit_error = ($countones(syndrome_o) == 1);

  assign data_o = data_i ^ flip;
  assign single_o = syndrome_odd && ((flip != '0) || check_bit_error);
  assign double_o = syndrome_nonzero && !single_o;

endmodule
