// kn_data_bank under the gate-level reset check: idle, then queued operations
// with their row searches, and rows written and read back through the command
// register
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  // Layout build: 256 sets over four banks, so 64 rows of 16 ways
  localparam int unsigned NumSets = 256;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned RowW = SetW - KN_BANK_W;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned FillSlots = 4;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned IdleCycles = 100;
  localparam int unsigned Ops = 3;
  localparam int unsigned Rows = 4;

  logic push;
  kn_data_op_t push_op;
  logic pop;
  logic head_valid;
  kn_data_op_t head_op;
  logic [CountW-1:0] count;
  logic [SetW-1:0] lock_set;
  logic [KN_WAYS-1:0] lock_ways;
  logic [FillSlots-1:0][SetW-1:0] fill_set;
  logic [FillSlots-1:0][KN_WAY_W-1:0] fill_way;
  logic [FillSlots-1:0] fill_conflict;
  logic access;
  logic write;
  logic load;
  logic [RowW-1:0] row;
  logic [KN_WAY_W-1:0] way;
  logic [KN_ROW_W-1:0] wdata;
  logic [KN_ROW_W-1:0] rdata;

  // Queued operations: an RMW, a read and a full-line write, each to its own
  // set and way
  kn_dop_e op_dop[Ops];
  logic [SetW-1:0] op_set[Ops];
  logic [KN_WAY_W-1:0] op_way[Ops];
  logic [KN_LINE_W-1:0] op_line[Ops];

  // Rows written and read back
  logic [RowW-1:0] test_row[Rows];
  logic [KN_WAY_W-1:0] test_way[Rows];

  // Byte pattern that names the row and the way
  function automatic logic [KN_ROW_W-1:0] pattern(int index);
    return KN_ROW_W'({(KN_ROW_W / 8 + 1) {8'h50 + 8'(index)}});
  endfunction

  function automatic kn_data_op_t make_op(int index);
    kn_data_op_t op;
    op = '0;
    op.dop = op_dop[index];
    op.set = KN_SET_W_MAX'(op_set[index]);
    op.way = op_way[index];
    op.line = op_line[index];
    op.tag = KN_RSP_TAG_W'(index + 1);
    return op;
  endfunction

  task automatic check(input logic ok, input string what);
    if (ok !== 1'b1) begin
      $display("GLS ERROR: %s", what);
      errors_o++;
    end
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    push = 1'b0;
    push_op = '0;
    pop = 1'b0;
    lock_set = '0;
    fill_set = '0;
    fill_way = '0;
    access = 1'b0;
    write = 1'b0;
    load = 1'b0;
    row = '0;
    way = '0;
    wdata = '0;

    op_dop[0] = KN_DOP_RMW;
    op_set[0] = SetW'(8'h15);
    op_way[0] = KN_WAY_W'(3);
    op_line[0] = KN_LINE_W'(42'h2_5A3C_0115);
    op_dop[1] = KN_DOP_READ;
    op_set[1] = SetW'(8'h26);
    op_way[1] = KN_WAY_W'(9);
    op_line[1] = KN_LINE_W'(42'h1_0F00_0226);
    op_dop[2] = KN_DOP_WRITE_FULL;
    op_set[2] = SetW'(8'hF7);
    op_way[2] = KN_WAY_W'(14);
    op_line[2] = KN_LINE_W'(42'h3_7777_33F7);

    test_row[0] = RowW'(0);
    test_way[0] = KN_WAY_W'(0);
    test_row[1] = RowW'(17);
    test_way[1] = KN_WAY_W'(5);
    test_row[2] = RowW'(63);
    test_way[2] = KN_WAY_W'(15);
    test_row[3] = RowW'(17);
    test_way[3] = KN_WAY_W'(6);
  end

  // The netlist is synthesized with the layout build's sizes
  kn_data_bank u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_op_i      (push_op),
      .pop_i          (pop),
      .head_valid_o   (head_valid),
      .head_op_o      (head_op),
      .count_o        (count),
      .lock_set_i     (lock_set),
      .lock_ways_o    (lock_ways),
      .fill_set_i     (fill_set),
      .fill_way_i     (fill_way),
      .fill_conflict_o(fill_conflict),
      .pwr_down_i     ('0),
      .access_i       (access),
      .write_i        (write),
      .load_i         (load),
      .row_i          (row),
      .way_i          (way),
      .wdata_i        (wdata),
      .rdata_o        (rdata)
  );

  assign control_o = 1024'({head_valid, count, lock_ways, fill_conflict});

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    check(head_valid === 1'b0 && count === '0 && lock_ways === '0 && fill_conflict === '0,
          $sformatf(
          "valid %b, count %0d, locks %h, fill conflicts %b while idle",
          head_valid,
          count,
          lock_ways,
          fill_conflict
          ));

    // Queue three operations
    for (int i = 0; i < Ops; i++) begin
      @(negedge clk_i);
      push = 1'b1;
      push_op = make_op(i);
    end
    @(negedge clk_i) push = 1'b0;
    check(count === CountW'(Ops), $sformatf("count %0d after %0d pushes", count, Ops));

    // Only the queued RMW locks its row, and a fill conflicts only with a
    // queued access to its own row
    lock_set = op_set[0];
    fill_set[0] = op_set[1];
    fill_way[0] = op_way[1];
    fill_set[1] = op_set[1];
    fill_way[1] = op_way[0];
    fill_set[2] = op_set[2];
    fill_way[2] = op_way[2];
    fill_set[3] = op_set[0];
    fill_way[3] = op_way[0];
    #0.2;
    check(lock_ways === KN_WAYS'(1) << op_way[0], $sformatf(
          "locks %h on set %h", lock_ways, lock_set));
    check(fill_conflict === 4'b1101, $sformatf("fill conflicts %b, expected 1101", fill_conflict));
    lock_set = op_set[1];
    #0.2;
    check(lock_ways === '0, $sformatf("locks %h on set %h", lock_ways, lock_set));

    // Pop in order; the low line bits come back from the set
    for (int i = 0; i < Ops; i++) begin
      kn_data_op_t expected;
      expected = make_op(i);
      expected.line[SetW-1:0] = op_set[i];
      check(head_valid === 1'b1 && head_op === expected, $sformatf(
            "head %0d valid %b op %h, expected %h", i, head_valid, head_op, expected));
      pop = 1'b1;
      @(negedge clk_i) pop = 1'b0;
    end
    check(head_valid === 1'b0 && count === '0 && lock_ways === '0, $sformatf(
          "valid %b, count %0d, locks %h after the pops", head_valid, count, lock_ways));

    // Write every test row, then read each back
    for (int i = 0; i < Rows; i++) begin
      access = 1'b1;
      write = 1'b1;
      load = 1'b1;
      row = test_row[i];
      way = test_way[i];
      wdata = pattern(i);
      @(negedge clk_i);
    end
    access = 1'b0;
    write  = 1'b0;
    load   = 1'b0;
    @(negedge clk_i);
    for (int i = 0; i < Rows; i++) begin
      access = 1'b1;
      row = test_row[i];
      way = test_way[i];
      @(negedge clk_i) access = 1'b0;
      // Command register, RAM, then the row register
      repeat (2) @(negedge clk_i);
      check(rdata === pattern(i), $sformatf(
            "row %0d way %0d read %h", test_row[i], test_way[i], rdata));
    end

    $display("kn_data_bank: %0d operations queued and %0d rows read back", Ops, Rows);
    done_o = 1'b1;
  end

endmodule
