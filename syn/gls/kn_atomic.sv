// kn_atomic under the gate-level reset check: no monitor after reset, then an
// exclusive read that sets one and a write to its line that clears it
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  localparam int unsigned IdleCycles = 100;
  localparam int unsigned SettleCycles = 4;
  localparam logic [KN_LINE_W-1:0] Line = KN_LINE_W'(42'h2_0000_0C40);
  localparam logic [KN_PORT_W-1:0] Port = KN_PORT_W'(1);
  localparam logic [KN_ID_W-1:0] Id = KN_ID_W'(8'h5C);

  logic set_t4;
  logic clear_t4;
  logic excl_ok;
  logic busy;
  logic pair_busy;
  logic [KN_EXCL_MONS-1:0] valid;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    set_t4   = 1'b0;
    clear_t4 = 1'b0;
  end

  kn_atomic u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_t2_i        (Line),
      .by_line_t2_i     (1'b1),
      .port_t2_i        (Port),
      .id_t2_i          (Id),
      .same_line_t4_t2_i(set_t4 || clear_t4),
      .line_t3_i        (Line),
      .by_line_t3_i     (1'b1),
      .port_t3_i        (Port),
      .id_t3_i          (Id),
      .same_line_t4_i   (1'b0),
      .excl_ok_t3_o     (excl_ok),
      .busy_t3_o        (busy),
      .pair_busy_t3_o   (pair_busy),
      .set_t4_i         (set_t4),
      .clear_t4_i       (clear_t4),
      .line_t4_i        (Line),
      .port_t4_i        (Port),
      .id_t4_i          (Id),
      .alloc_t4_i       (1'b0),
      .alloc_idx_t4_i   ('0),
      .alloc_set_t4_i   (1'b0),
      .alloc_clear_t4_i (1'b0),
      .append_t4_i      (1'b0),
      .append_idx_t4_i  ('0),
      .append_clear_t4_i(1'b0),
      .merge_done_i     (1'b0),
      .merge_done_idx_i ('0),
      .merge_err_i      (1'b0),
      .retire_i         (1'b0),
      .retire_idx_i     ('0),
      .retire_line_i    ('0),
      .valid_o          (valid)
  );

  assign control_o = 1024'({excl_ok, busy, pair_busy, valid});

  function automatic int ones(logic [KN_EXCL_MONS-1:0] bits);
    int count = 0;
    for (int index = 0; index < KN_EXCL_MONS; index++) count += int'(bits[index] === 1'b1);
    return count;
  endfunction

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (valid !== '0 || excl_ok !== 1'b0 || busy !== 1'b0 || pair_busy !== 1'b0) begin
      $display("GLS ERROR: monitors %h, check %b, busy %b %b after reset", valid, excl_ok, busy,
               pair_busy);
      errors_o++;
    end

    // Exclusive read commits in T4
    @(negedge clk_i) set_t4 = 1'b1;
    @(negedge clk_i) set_t4 = 1'b0;
    repeat (SettleCycles) @(posedge clk_i);
    if (ones(valid) != 1 || excl_ok !== 1'b1) begin
      $display("GLS ERROR: after the exclusive read, monitors %h, check %b", valid, excl_ok);
      errors_o++;
    end

    // A write to the line clears its monitor
    @(negedge clk_i) clear_t4 = 1'b1;
    @(negedge clk_i) clear_t4 = 1'b0;
    repeat (SettleCycles) @(posedge clk_i);
    if (valid !== '0) begin
      $display("GLS ERROR: after the write, monitors %h", valid);
      errors_o++;
    end
    $display("kn_atomic: monitor set and cleared");
    done_o = 1'b1;
  end

endmodule
