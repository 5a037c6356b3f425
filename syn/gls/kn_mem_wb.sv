// kn_mem_wb under the gate-level reset check: every data entry free and no
// W beat or forward copy offered while idle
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
  localparam int unsigned CheckCycles = 50;

  logic [KN_WB_W-1:0] wb_idx;
  logic [KN_WB_W:0] wb_free_count;
  logic fwd_busy;
  logic fwd_valid;
  logic wvalid;
  logic wb_freed;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
  end

  kn_mem_wb u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (1'b0),
      .wb_idx_o       (wb_idx),
      .wb_free_count_o(wb_free_count),
      .pin_i          (1'b0),
      .pin_idx_i      ('0),
      .wb_valid_i     (1'b0),
      .wb_i           ('0),
      .issue_go_i     (1'b0),
      .issue_wb_idx_i ('0),
      .fwd_go_i       (1'b0),
      .fwd_wb_idx_i   ('0),
      .fwd_mshr_idx_i ('0),
      .fwd_busy_o     (fwd_busy),
      .fwd_valid_o    (fwd_valid),
      .fwd_fill_o     (),
      .fwd_take_i     (1'b1),
      .wvalid_o       (wvalid),
      .wready_i       (1'b1),
      .wdata_o        (),
      .wstrb_o        (),
      .wb_freed_o     (wb_freed)
  );

  assign control_o = 1024'({wb_idx, wb_free_count, fwd_busy, fwd_valid, wvalid, wb_freed});

  initial begin
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);

    // Every entry free, the first one handed out next
    repeat (CheckCycles) begin
      @(negedge clk_i);
      if (wb_free_count !== (KN_WB_W + 1)'(KN_WB_DEPTH) || wb_idx !== '0) begin
        $display("GLS ERROR: %0d write-back entries free, next %0d", wb_free_count, wb_idx);
        errors_o++;
      end
      if ({fwd_busy, fwd_valid, wvalid, wb_freed} !== '0) begin
        $display("GLS ERROR: idle buffer shows forward %b%b, W %b, freed %b", fwd_busy, fwd_valid,
                 wvalid, wb_freed);
        errors_o++;
      end
    end
    $display("kn_mem_wb: %0d write-back entries free", wb_free_count);
    done_o = 1'b1;
  end

endmodule
