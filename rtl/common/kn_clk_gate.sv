// Clock gate with a latch that is transparent while the clock is low.
module kn_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic enable_latched;

  // Behavioral model of an integrated clock-gating cell; a library cell
  // replaces it in a physical build.
  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latched;

endmodule
