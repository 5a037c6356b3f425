// Formal harness of kn_rob with two IDs.
//
// The harness plays the read split and the slices: bursts of legal shape,
// some of them answered at the port, reserve and allocate slots as
// kn_dist_rd_split does, and every line is answered once, in any order. One
// burst, chosen freely, is watched: its lines carry data 1 and all others
// data 0. We check that every older burst of its ID has left before its first
// beat, that no other beat comes between its beats, that its beats come out
// once with RLAST on the last, and that no beat leaves for an ID with nothing
// outstanding. Because the watched burst is arbitrary, this is per-ID order
// for every burst.
module kn_rob_formal #(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned MAX_LINES = 2,
    localparam int unsigned SlotW     = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free choices of the environment
    input logic                  new_burst_i,
    input logic                  id_i,
    input logic                  err_i,
    input logic                  watch_i,
    input logic [      1:0]      len_i,
    input logic [      1:0]      lines_m1_i,
    input logic [      3:0][1:0] beat_line_i,
    input logic                  next_line_i,
    input logic                  rsp_valid_i,
    input logic [SlotW-1:0]      rsp_slot_i,
    input logic                  r_ready_i
);

  // Bursts of one ID in the ROB and the R register
  localparam int unsigned CountW = SlotW + 1;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Burst being allocated
  logic busy_q;
  logic cur_id_q;
  logic [1:0] cur_len_q;
  logic cur_err_q;
  logic cur_watched_q;
  logic [1:0] cur_lines_m1_q;
  logic [3:0][1:0] cur_beat_line_q;
  logic [1:0] index_q;

  logic rsv_ready;
  logic [SlotW-1:0] alloc_slot;
  logic first;
  logic alloc;
  logic last;
  logic a_id;
  logic [1:0] a_len;
  logic a_err;
  logic a_watched;
  logic [1:0] a_lines_m1;
  logic [3:0][1:0] a_beat_line;
  logic watch;

  logic [1:0][CountW-1:0] open_q;
  logic [DEPTH-1:0] owed_q;
  logic [DEPTH-1:0] tag_q;

  // Watched burst
  logic w_armed_q;
  logic w_id_q;
  logic [1:0] w_len_q;
  logic [CountW-1:0] w_older_q;
  logic w_in_q;
  logic w_done_q;
  logic [1:0] w_beat_q;

  assign first = !busy_q && new_burst_i && rsv_ready;
  assign watch = first && watch_i && !err_i && !w_armed_q;
  assign alloc = first || (busy_q && next_line_i);
  assign a_id = busy_q ? cur_id_q : id_i;
  assign a_len = busy_q ? cur_len_q : len_i;
  assign a_err = busy_q ? cur_err_q : err_i;
  assign a_watched = busy_q ? cur_watched_q : watch;
  assign a_lines_m1 = busy_q ? cur_lines_m1_q : lines_m1_i;
  assign a_beat_line = busy_q ? cur_beat_line_q : beat_line_i;
  assign last = (index_q == a_lines_m1);

  // Legal shapes: runs of beats, line requests in beat order
  always_comb begin
    if (!busy_q && new_burst_i) begin
      if (err_i) begin
        assume (lines_m1_i == '0);
        assume (beat_line_i == '0);
      end else begin
        assume (32'(lines_m1_i) < MAX_LINES);
        assume (beat_line_i[0] == 2'd0);
        for (int beat = 1; beat < 4; beat++) begin
          if (2'(beat) <= len_i) begin
            assume ((beat_line_i[beat] == beat_line_i[beat-1])
                    || (beat_line_i[beat] == beat_line_i[beat-1] + 2'd1));
          end
        end
        assume (beat_line_i[len_i] == lines_m1_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      index_q <= '0;
      cur_id_q <= 1'b0;
      cur_len_q <= '0;
      cur_err_q <= 1'b0;
      cur_watched_q <= 1'b0;
      cur_lines_m1_q <= '0;
      cur_beat_line_q <= '0;
    end else if (alloc) begin
      busy_q  <= !last;
      index_q <= last ? '0 : index_q + 2'd1;
      if (first) begin
        cur_id_q <= id_i;
        cur_len_q <= len_i;
        cur_err_q <= err_i;
        cur_watched_q <= watch;
        cur_lines_m1_q <= lines_m1_i;
        cur_beat_line_q <= beat_line_i;
      end
    end
  end

  // Every line answered once
  always_comb begin
    if (rsp_valid_i) assume (owed_q[rsp_slot_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      if (rsp_valid_i) owed_q[rsp_slot_i] <= 1'b0;
      if (alloc && !a_err) owed_q[alloc_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) tag_q[alloc_slot] <= a_watched;
  end

  // Device under proof
  logic r_valid;
  logic r_id;
  logic r_data;
  kn_pkg::kn_resp_e r_resp;
  logic r_last;
  logic fire;

  kn_rob #(
      .DEPTH    (DEPTH),
      .ID_W     (1),
      .DATA_W   (1),
      .MAX_LINES(MAX_LINES)
  ) u_rob (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .split_rob_rsv_valid_i      (first),
      .split_rob_rsv_lines_i      (3'(lines_m1_i) + 3'd1),
      .rob_split_rsv_ready_o      (rsv_ready),
      .split_rob_alloc_valid_i    (alloc),
      .split_rob_alloc_first_i    (first),
      .split_rob_alloc_last_i     (last),
      .split_rob_alloc_err_i      (a_err),
      .split_rob_alloc_id_i       (a_id),
      .split_rob_alloc_len_i      (8'(a_len)),
      .split_rob_alloc_index_i    (index_q),
      .split_rob_alloc_beat_line_i(a_beat_line),
      .rob_split_alloc_slot_o     (alloc_slot),
      .buf_rob_valid_i            (rsp_valid_i),
      .buf_rob_slot_i             (rsp_slot_i),
      .buf_rob_resp_i             (kn_pkg::KN_RESP_OKAY),
      .buf_rob_data_i             (tag_q[rsp_slot_i]),
      .rob_r_valid_o              (r_valid),
      .rob_r_ready_i              (r_ready_i),
      .rob_r_id_o                 (r_id),
      .rob_r_data_o               (r_data),
      .rob_r_resp_o               (r_resp),
      .rob_r_last_o               (r_last)
  );

  assign fire = r_valid && r_ready_i;

  // Open bursts per ID, from creation to their last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        open_q[id] <= open_q[id] + CountW'(first && (id_i == 1'(id)))
            - CountW'(fire && r_last && (r_id == 1'(id)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_armed_q <= 1'b0;
      w_id_q <= 1'b0;
      w_len_q <= '0;
      w_older_q <= '0;
      w_in_q <= 1'b0;
      w_done_q <= 1'b0;
      w_beat_q <= '0;
    end else begin
      if (watch) begin
        w_armed_q <= 1'b1;
        w_id_q <= id_i;
        w_len_q <= len_i;
        w_older_q <= open_q[id_i] - CountW'(fire && r_last && (r_id == id_i));
      end
      if (fire && w_armed_q && !w_done_q) begin
        if (r_data) begin
          w_in_q   <= !r_last;
          w_done_q <= r_last;
          w_beat_q <= w_beat_q + 2'd1;
        end else if (r_last && (r_id == w_id_q)) begin
          w_older_q <= w_older_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && fire) begin
      assert (open_q[r_id] != '0);
      if (r_data) begin
        assert (w_armed_q && !w_done_q);
        assert (r_id == w_id_q);
        assert (w_older_q == '0);
        assert (r_last == (w_beat_q == w_len_q));
        assert (r_resp == kn_pkg::KN_RESP_OKAY);
      end else begin
        assert (!w_in_q);
        if (w_armed_q && !w_done_q && r_last && (r_id == w_id_q)) begin
          assert (w_older_q != '0);
        end
      end
    end
  end

endmodule
