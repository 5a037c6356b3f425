// Bound checker of the register block: APB4 protocol, status bus and
// broadcast rules.
module kn_csr_chk
  import kn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = KN_NUM_SLICES
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic [15:0] apb_paddr_i,
    input logic        apb_pwrite_i,
    input logic [31:0] apb_pwdata_i,
    input logic [ 3:0] apb_pstrb_i,
    input logic        apb_pready_o,
    input logic        apb_pslverr_o,
    input logic        irq_o,
    input logic        init_done,
    input logic        maint_busy,

    input logic                  csr_slice_part_wr_o,
    input logic                  csr_slice_part_wr_reg_o,
    input logic                  csr_slice_maint_start_o,
    input logic [NUM_SLICES-1:0] csr_slice_inject_o,
    input logic [NUM_SLICES-1:0] csr_slice_stat_req_o,
    input logic [NUM_SLICES-1:0] slice_csr_stat_valid_i,
    input logic [NUM_SLICES-1:0] slice_csr_err_valid_i,
    input logic [NUM_SLICES-1:0] csr_slice_err_ready_o
);

  `include "kn_chk_prologue.svh"

  // Status request in flight, tracked here independently of the design
  logic stat_busy_q;
  logic [NUM_SLICES-1:0] stat_slice_q;
  logic stat_answered;

  assign stat_answered = stat_busy_q && ((slice_csr_stat_valid_i & stat_slice_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_busy_q  <= 1'b0;
      stat_slice_q <= '0;
    end else if (csr_slice_stat_req_o != '0) begin
      stat_busy_q  <= !((slice_csr_stat_valid_i & csr_slice_stat_req_o) != '0);
      stat_slice_q <= csr_slice_stat_req_o;
    end else if (stat_answered) begin
      stat_busy_q <= 1'b0;
    end
  end

  // Cycles an access phase has waited after initialization, leaving out those
  // with a status request out. The longest other wait is the withdrawal of an
  // armed injection. An access held over initialization decodes a cycle late
  // but never meets an armed flip, because ARM is cleared by reset.
  localparam int unsigned AnswerBound = kn_csr_pkg::KN_INJECT_WITHDRAW_CYCLES;
  localparam int unsigned AnswerW = $clog2(AnswerBound + 2);

  logic access_waiting;
  logic access_counted;
  logic [AnswerW-1:0] access_wait_q;

  assign access_waiting = apb_psel_i && apb_penable_i && !apb_pready_o;
  assign access_counted = init_done && !stat_busy_q && (csr_slice_stat_req_o == '0) &&
      (access_wait_q != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_wait_q <= '0;
    end else if (!access_waiting) begin
      access_wait_q <= '0;
    end else if (access_counted) begin
      access_wait_q <= access_wait_q + 1'b1;
    end
  end

  // APB4 master rules
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (check_off) apb_psel_i && !apb_penable_i |=>
      apb_psel_i && apb_penable_i)
  else $error("APB setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (check_off) $rose(
      apb_penable_i
  ) |-> $past(
      apb_psel_i && !apb_penable_i
  ))
  else $error("PENABLE rose without a setup phase");

  a_stable_during_wait :
  assert property (@(posedge clk_i) disable iff (check_off)
      apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && apb_penable_i &&
      $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ) && $stable(
      apb_pstrb_i
  ))
  else $error("APB request changed during a wait state");

  // Slave rules
  a_pready_in_access :
  assert property (@(posedge clk_i) disable iff (check_off) apb_pready_o |->
      apb_psel_i && apb_penable_i)
  else $error("PREADY outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk_i) disable iff (check_off) apb_pslverr_o |-> apb_pready_o)
  else $error("PSLVERR without PREADY");

  a_held_until_init :
  assert property (@(posedge clk_i) disable iff (check_off) apb_pready_o |-> init_done)
  else $error("access completed before initialization");

  a_access_answered :
  assert property (@(posedge clk_i) disable iff (check_off) access_wait_q <= AnswerW'(AnswerBound))
  else $error("access phase not answered after initialization");

  a_broadcast_with_pready :
  assert property (@(posedge clk_i) disable iff (check_off) csr_slice_part_wr_o |-> apb_pready_o)
  else $error("partition write broadcast outside its access");

  a_regulator_flag_with_broadcast :
  assert property (@(posedge clk_i) disable iff (check_off)
                   csr_slice_part_wr_reg_o |-> csr_slice_part_wr_o)
  else $error("regulator write flag without a partition broadcast");

  // Status bus: one request at a time, to one slice
  a_stat_onehot :
  assert property (@(posedge clk_i) disable iff (check_off) $onehot0(csr_slice_stat_req_o))
  else $error("status request to several slices");

  a_stat_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (check_off) (csr_slice_stat_req_o != '0) |->
      !stat_busy_q)
  else $error("status request while another is outstanding");

  // Commands and injection
  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (check_off) csr_slice_maint_start_o |=>
      !csr_slice_maint_start_o)
  else $error("maintenance start longer than one cycle");

  a_start_sets_busy :
  assert property (@(posedge clk_i) disable iff (check_off) csr_slice_maint_start_o |-> maint_busy)
  else $error("maintenance start without busy");

  a_inject_onehot :
  assert property (@(posedge clk_i) disable iff (check_off) $onehot0(csr_slice_inject_o))
  else $error("injection armed in several slices");

  // Error events: one grant, to a requester
  a_err_grant :
  assert property (@(posedge clk_i) disable iff (check_off) $onehot0(
      csr_slice_err_ready_o
  ) && ((csr_slice_err_ready_o & ~slice_csr_err_valid_i) == '0))
  else $error("error grant not one-hot or to an idle slice");

endmodule
