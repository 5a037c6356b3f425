// Reset check of a synthesized unit netlist from X, generic over the unit
//
// The unit wrapper kn_gls_unit (syn/gls/<unit>.sv) ties the unit's inputs to
// idle values, gathers its control outputs and may run a short sequence of its
// own after reset. Every flop of the netlist starts at X.
`timescale 1ns / 1ps

module kn_gls_tb;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned TailCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1023:0] control;
  logic unit_done;
  int unit_errors;
  int errors = 0;
  int cycles = 0;

  always #1.175 clk = ~clk;

  kn_gls_unit u_unit (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .control_o(control),
      .done_o   (unit_done),
      .errors_o (unit_errors)
  );

  // Control outputs must be known from the first edge in reset on
  always @(posedge clk) begin
    if ($isunknown(control)) begin
      $display("GLS ERROR at %0t (%s): control output unknown, %b", $time,
               rst_n ? "after reset" : "in reset", control);
      errors++;
    end
  end

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    while (unit_done !== 1'b1 && cycles < MaxCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (unit_done !== 1'b1) begin
      $display("GLS ERROR: unit sequence not done after %0d cycles", MaxCycles);
      errors++;
    end
    repeat (TailCycles) @(posedge clk);
    #0.1;
    errors += unit_errors;
    if (errors == 0) begin
      $display("GLS PASS after %0d cycles", cycles);
    end else begin
      $display("GLS FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
