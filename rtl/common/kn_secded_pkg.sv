// Hsiao SECDED code shared by the encoder and the decoder.
//
// The check width is the smallest R with 2**(R-1) - R odd-weight columns of
// weight three or more, which equals the extended Hamming width (Hamming bits
// plus one). Data bit i takes the i-th such column in order of weight and then
// of value, and check bit j has the unit column with bit j set.
package kn_secded_pkg;

  localparam int unsigned MaxCheckW = 16;

  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned check_w = 2;
    while (((1 << (check_w - 1)) - check_w) < data_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  function automatic logic [MaxCheckW-1:0] secded_column(int unsigned check_w, int unsigned index);
    int unsigned found = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            return MaxCheckW'(value);
          end
          found++;
        end
      end
    end
    return '0;
  endfunction

endpackage
