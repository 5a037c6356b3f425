// Bound checker of kn_data.
module kn_data_chk
  import kn_pkg::*;
  import kn_data_pkg::*;
#(
    parameter int unsigned NUM_SETS = KN_NUM_SETS,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned RowW = SET_W - KN_BANK_W,
    localparam int unsigned QueueCountW = $clog2(KN_BANK_QUEUE_DEPTH + 1),
    localparam int unsigned RspCountW = $clog2(KN_RSP_FIFO_DEPTH) + 1,
    localparam int unsigned FifoCountW = $clog2(KN_RSP_FIFO_DEPTH + 1),
    localparam int unsigned SlotW = $clog2(KN_FILL_QUEUE_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [KN_BANKS-1:0]                  bank_push_i,
    input logic [KN_BANKS-1:0]                  bank_pop_i,
    input logic [KN_BANKS-1:0][QueueCountW-1:0] queue_count_i,
    input logic [KN_BANKS-1:0]                  bank_access_i,
    input logic [KN_BANKS-1:0]                  bank_write_i,
    input logic [KN_BANKS-1:0][       RowW-1:0] bank_row_i,
    input logic [KN_BANKS-1:0][   KN_WAY_W-1:0] bank_way_i,

    input logic                    acc_lock_i,
    input logic [KN_SET_W_MAX-1:0] acc_set_i,
    input logic [    KN_WAY_W-1:0] acc_way_i,
    input logic                    row_lock_i,
    input logic [KN_SET_W_MAX-1:0] row_set_i,
    input logic [    KN_WAY_W-1:0] row_way_i,
    input logic                    rd_lock_i,
    input logic [KN_SET_W_MAX-1:0] rd_set_i,
    input logic [    KN_WAY_W-1:0] rd_way_i,
    input logic                    mod_valid_i,
    input logic [KN_SET_W_MAX-1:0] mod_set_i,
    input logic [    KN_WAY_W-1:0] mod_way_i,
    input logic [   KN_BANK_W-1:0] mod_bank_i,
    input logic                    wr_valid_i,
    input logic [   KN_BANK_W-1:0] wr_bank_i,

    input logic                  rsp_reserve_i,
    input logic                  ack_reserve_i,
    input logic                  ack_t4_i,
    input logic                  merge_rsp_take_i,
    input logic                  merge_ack_take_i,
    input logic [ RspCountW-1:0] rsp_free_i,
    input logic [ RspCountW-1:0] ack_free_i,
    input logic [ RspCountW-1:0] rsp_shown_i,
    input logic [ RspCountW-1:0] ack_shown_i,
    input logic [FifoCountW-1:0] rsp_count_i,
    input logic [FifoCountW-1:0] ack_count_i,

    input logic [KN_FILL_QUEUE_DEPTH-1:0] slot_bank_i,
    input logic [KN_FILL_QUEUE_DEPTH-1:0] slot_starved_i,
    input logic [KN_FILL_QUEUE_DEPTH-1:0] slot_row_ok_i,
    input logic                           fill_write_i,
    input logic [              SlotW-1:0] fill_write_idx_i,

    input logic wdb_rd_i,
    input logic merge_wdb_rd_i,

    input logic err_push_i,
    input logic err_full_i,
    input logic fix_push_i,
    input logic fix_full_i,
    input logic local_valid_i,
    input logic local_take_i,

    input logic inject_i,
    input logic inject_apply_i
);

  `include "kn_chk_prologue.svh"

  default disable iff (check_off);

  // Bank queues
  for (genvar b = 0; b < KN_BANKS; b++) begin : g_bank
    a_queue_no_overflow :
    assert property (bank_push_i[b] |-> ((queue_count_i[b] < QueueCountW'(KN_BANK_QUEUE_DEPTH))
                                         || bank_pop_i[b]))
    else $error("bank %0d queue overflow", b);

    a_queue_no_underflow :
    assert property (bank_pop_i[b] |-> (queue_count_i[b] != '0))
    else $error("bank %0d queue popped empty", b);

    // Row lock: no bank command for a row whose RMW write is still ahead. The
    // write of the RMW itself is the command of the write stage.
    a_row_lock_access_stage :
    assert property ((bank_access_i[b] && acc_lock_i && (acc_set_i[KN_BANK_W-1:0] == KN_BANK_W'(b)))
                     |-> !((bank_row_i[b] == acc_set_i[SET_W-1:KN_BANK_W])
                           && (bank_way_i[b] == acc_way_i)))
    else $error("bank %0d row accessed while its RMW is in the access stage", b);

    a_row_lock_row_stage :
    assert property ((bank_access_i[b] && row_lock_i && (row_set_i[KN_BANK_W-1:0] == KN_BANK_W'(b)))
                     |-> !((bank_row_i[b] == row_set_i[SET_W-1:KN_BANK_W])
                           && (bank_way_i[b] == row_way_i)))
    else $error("bank %0d row accessed while its RMW is in the row stage", b);

    a_row_lock_read_stage :
    assert property ((bank_access_i[b] && rd_lock_i && (rd_set_i[KN_BANK_W-1:0] == KN_BANK_W'(b)))
                     |-> !((bank_row_i[b] == rd_set_i[SET_W-1:KN_BANK_W])
                           && (bank_way_i[b] == rd_way_i)))
    else $error("bank %0d row accessed while its RMW is in the read stage", b);

    a_row_lock_modify_stage :
    assert property ((bank_access_i[b] && mod_valid_i && (mod_bank_i == KN_BANK_W'(b)))
                     |-> !((bank_row_i[b] == mod_set_i[SET_W-1:KN_BANK_W])
                           && (bank_way_i[b] == mod_way_i)))
    else $error("bank %0d row accessed while its RMW is in the modify stage", b);

    a_rmw_write_slot :
    assert property ((wr_valid_i && (wr_bank_i == KN_BANK_W'(b)))
                     |-> (bank_access_i[b] && bank_write_i[b]))
    else $error("bank %0d RMW write did not get its slot", b);
  end

  // Response FIFOs are never committed beyond their entries
  a_rsp_no_over_reserve :
  assert property ((32'(rsp_reserve_i) + 32'(merge_rsp_take_i)) <= 32'(rsp_free_i))
  else $error("response entry reserved with none free");

  a_ack_no_over_reserve :
  assert property ((32'(ack_reserve_i) + 32'(merge_ack_take_i)) <= 32'(ack_free_i))
  else $error("acknowledgement entry reserved with none free");

  a_rsp_commit_bound :
  assert property ((32'(rsp_free_i) + 32'(rsp_count_i)) <= KN_RSP_FIFO_DEPTH)
  else $error("response FIFO over-committed");

  a_ack_commit_bound :
  assert property ((32'(ack_free_i) + 32'(ack_count_i)) <= KN_RSP_FIFO_DEPTH)
  else $error("acknowledgement FIFO over-committed");

  // The tag pipe is never shown more entries than it may reserve, and a count
  // it could reserve from never drops to zero under its reservation
  a_rsp_shown_bound :
  assert property (rsp_shown_i <= rsp_free_i)
  else $error("response entries shown beyond the free count");

  a_ack_shown_bound :
  assert property (ack_shown_i <= ack_free_i)
  else $error("acknowledgement entries shown beyond the free count");

  a_rsp_shown_covers_t4 :
  assert property (rsp_reserve_i |-> (rsp_shown_i != '0))
  else $error("response reservation in T4 with no entry shown");

  a_ack_shown_covers_t4 :
  assert property (ack_reserve_i |-> (ack_shown_i != '0))
  else $error("acknowledgement reservation in T4 with no entry shown");

  // The tag pipe never holds every acknowledgement entry: one is free, pushed
  // or being pushed by the fill merge, so a waiting merge walk gets one
  logic merge_ack_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_ack_push_q <= 1'b0;
    end else begin
      merge_ack_push_q <= merge_ack_take_i;
    end
  end

  a_ack_merge_reserve :
  assert property ((32'(ack_free_i) + 32'(ack_count_i) + 32'(merge_ack_push_q)) >= 1)
  else $error("every acknowledgement entry reserved by the tag pipe");

  a_ack_shown_leaves_merge_entry :
  assert property (32'(ack_shown_i) < KN_RSP_FIFO_DEPTH)
  else $error("tag pipe shown every acknowledgement entry");

  // Error events and correction requests always find room
  a_err_no_drop :
  assert property (err_push_i |-> !err_full_i)
  else $error("data error event pushed into a full FIFO");

  a_fix_no_drop :
  assert property ((fix_push_i && fix_full_i) |-> (!local_valid_i || local_take_i))
  else $error("correction request with its FIFO and the local slot full");

  // Injection: a flip needs the request of the cycle before, and a request
  // held after its flip flips nothing more
  logic inject_served_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_served_q <= 1'b0;
    end else begin
      inject_served_q <= inject_i && (inject_served_q || inject_apply_i);
    end
  end

  a_inject_needs_request :
  assert property (inject_apply_i |-> $past(inject_i))
  else $error("data flip applied after its request was withdrawn");

  a_inject_once_per_request :
  assert property (inject_served_q |-> !inject_apply_i)
  else $error("second data flip from one injection request");

  a_ack_t4_reserved :
  assert property (ack_t4_i |-> ack_reserve_i)
  else $error("T4 acknowledgement without its reservation");

  a_wdb_port_merge_first :
  assert property (merge_wdb_rd_i |-> wdb_rd_i)
  else $error("merge lost the WDB port");

  // Fill starvation bound: a starved fill whose row is free is written once
  // the RMW writes in flight to its bank have loaded, at most one per stage
  for (genvar i = 0; i < KN_FILL_QUEUE_DEPTH; i++) begin : g_slot
    logic [3:0] ready_wait_q;
    logic written;

    assign written = fill_write_i && (fill_write_idx_i == SlotW'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_wait_q <= '0;
      end else if (!slot_bank_i[i] || written) begin
        ready_wait_q <= '0;
      end else if (slot_starved_i[i] && slot_row_ok_i[i] && (ready_wait_q != '1)) begin
        ready_wait_q <= ready_wait_q + 1'b1;
      end
    end

    a_starved_fill_written :
    assert property (ready_wait_q <= 4'(KN_RMW_STAGES))
    else $error("starved fill in slot %0d not written", i);
  end

endmodule
