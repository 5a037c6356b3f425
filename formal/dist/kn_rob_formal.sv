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
//
// With KN_INVARIANTS the harness also keeps ghost state (the burst and line
// index of every slot, the shape and per-ID sequence number of every live
// burst, the beat in the R register) and asserts the invariants that make
// the properties 1-inductive at four slots.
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


`ifdef KN_INVARIANTS
  // Ghost state for the induction: the burst each slot belongs to, the
  // shape and per-ID sequence number of every live burst, and the beat held
  // in the R output register
  localparam int unsigned SeqW = SlotW + 1;
  localparam int unsigned DescLenLsb = 4 * SlotW;
  localparam int unsigned DescIdLsb = DescLenLsb + 8;
  localparam int unsigned LinkW = (SlotW > 1) ? SlotW : 1;

  logic [DEPTH-1:0] g_live_q;
  logic [DEPTH-1:0][SlotW-1:0] g_owner_q;
  logic [DEPTH-1:0][1:0] g_index_q;
  logic [DEPTH-1:0][SeqW-1:0] g_seq_q;
  logic [DEPTH-1:0][1:0] g_len_q;
  logic [DEPTH-1:0][1:0] g_lines_m1_q;
  logic [DEPTH-1:0][3:0][1:0] g_beat_line_q;
  logic [DEPTH-1:0] g_err_q;
  logic [DEPTH-1:0] g_id_q;
  logic r_gid_q;
  logic [1:0][SeqW-1:0] g_created_q;
  logic [1:0][SeqW-1:0] g_fin_q;
  logic [SlotW-1:0] w_slot_q;
  logic w_fin_q;
  logic r_tag_q;
  logic [1:0] r_beat_q;

  logic fin_valid;
  logic [SlotW-1:0] fin_slot;
  logic fin_id;
  logic [SlotW-1:0] burst_slot;
  logic issue_en;
  logic issue_start;
  logic issue_cur;
  logic [SlotW-1:0] issue_slot;

  assign fin_valid = u_rob.fin_valid;
  assign fin_slot = u_rob.fin_slot;
  assign fin_id = g_id_q[fin_slot];
  assign burst_slot = first ? alloc_slot : u_rob.burst_q;
  assign issue_en = u_rob.issue_en;
  assign issue_start = issue_en && u_rob.start;
  assign issue_cur = issue_en && !u_rob.start && u_rob.cur_issue;
  assign issue_slot = u_rob.start ? u_rob.start_slot : u_rob.cur_beat_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_live_q <= '0;
      g_created_q <= '0;
      g_fin_q <= '0;
      w_fin_q <= 1'b0;
      r_tag_q <= 1'b0;
      r_beat_q <= '0;
      r_gid_q <= 1'b0;
    end else begin
      if (first) begin
        g_live_q[alloc_slot] <= 1'b1;
        g_created_q[id_i] <= g_created_q[id_i] + 1'b1;
      end
      if (fin_valid) begin
        g_live_q[fin_slot] <= 1'b0;
        g_fin_q[fin_id] <= g_fin_q[fin_id] + 1'b1;
        if (w_armed_q && !w_fin_q && (fin_slot == w_slot_q)) w_fin_q <= 1'b1;
      end
      if (issue_start) begin
        r_tag_q  <= tag_q[issue_slot];
        r_beat_q <= '0;
        r_gid_q  <= g_id_q[issue_slot];
      end else if (issue_cur) begin
        r_tag_q  <= tag_q[issue_slot];
        r_beat_q <= u_rob.cur_beat_q[1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      g_owner_q[alloc_slot] <= burst_slot;
      g_index_q[alloc_slot] <= index_q;
    end
    if (first) begin
      g_seq_q[alloc_slot] <= g_created_q[id_i];
      g_len_q[alloc_slot] <= len_i;
      g_lines_m1_q[alloc_slot] <= lines_m1_i;
      g_beat_line_q[alloc_slot] <= beat_line_i;
      g_err_q[alloc_slot] <= err_i;
      g_id_q[alloc_slot] <= id_i;
    end
    if (watch) w_slot_q <= alloc_slot;
  end

  // Helpers
  function automatic logic [SlotW-1:0] next_slot(input logic [SlotW-1:0] slot);
    return SlotW'(u_rob.link_q[slot]);
  endfunction

  function automatic logic [SeqW-1:0] age(input logic [SlotW-1:0] slot);
    return g_seq_q[slot] - g_fin_q[g_id_q[slot]];
  endfunction

  logic [1:0][SeqW-1:0] live_count;
  logic [SlotW:0] free_count;
  logic [SeqW-1:0] older_live;
  logic [DEPTH-1:0][SlotW-1:0] desc_beat_slot;
  logic [DEPTH-1:0][3:0][SlotW-1:0] desc_slot;
  logic [DEPTH-1:0][7:0] desc_len;
  logic [DEPTH-1:0] desc_id;
  logic [DEPTH-1:0] current;
  logic [DEPTH-1:0][3:0] line_open;

  always_comb begin
    live_count = '0;
    free_count = '0;
    older_live = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (g_live_q[slot]) live_count[g_id_q[slot]] += 1'b1;
      free_count += (SlotW + 1)'(u_rob.free_q[slot]);
      if (g_live_q[slot] && (g_id_q[slot] == w_id_q) && (age(SlotW'(slot)) < age(w_slot_q))) begin
        older_live += 1'b1;
      end
      desc_len[slot]  = u_rob.u_desc_ram.array_q[slot][DescLenLsb+:8];
      desc_id[slot]   = u_rob.u_desc_ram.array_q[slot][DescIdLsb];
      desc_slot[slot] = u_rob.u_desc_ram.array_q[slot][0+:4*SlotW];
      // The burst on the R channel, and the beats whose line slot it still
      // holds: the first line's and those of lines with beats left to send
      current[slot]   = u_rob.cur_valid_q && (u_rob.cur_slot_q == SlotW'(slot));
      for (int beat = 0; beat < 4; beat++) begin
        line_open[slot][beat] = !current[slot] || (8'(beat) >= u_rob.cur_beat_q)
            || (g_beat_line_q[slot][beat] == 2'd0)
            || ((u_rob.cur_beat_q <= 8'(g_len_q[slot]))
                && (g_beat_line_q[slot][beat] == g_beat_line_q[slot][u_rob.cur_beat_q[1:0]]));
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      // Harness bookkeeping
      assert (32'(u_rob.rsv_count_q) + (busy_q ? 32'(cur_lines_m1_q - index_q) + 1 : 0)
              == 32'(free_count));
      for (int slot = 0; slot < DEPTH; slot++) begin
        assert (!(u_rob.free_q[slot] && owed_q[slot]));
        if (!u_rob.free_q[slot]) begin
          assert (g_live_q[g_owner_q[slot]]);
          assert (g_index_q[slot] <= g_lines_m1_q[g_owner_q[slot]]);
          assert ((g_index_q[slot] == '0) == (g_owner_q[slot] == SlotW'(slot)));
          assert (u_rob.present_q[slot] == !owed_q[slot]);
          if (current[g_owner_q[slot]] && (g_index_q[slot] != '0)) begin
            assert (g_index_q[slot] >= g_beat_line_q[g_owner_q[slot]][u_rob.cur_beat_q[1:0]]);
          end
          assert (owed_q[slot] || !g_err_q[g_owner_q[slot]] || (g_owner_q[slot] == SlotW'(slot)));
          assert (tag_q[slot] == (w_armed_q && !w_fin_q && (g_owner_q[slot] == w_slot_q)));
          assert (!u_rob.is_tail_q[slot] || g_live_q[slot]);
          if (u_rob.present_q[slot] && !g_err_q[g_owner_q[slot]]) begin
            assert (u_rob.u_data_ram.array_q[slot] == {kn_pkg::KN_RESP_OKAY, tag_q[slot]});
          end
          for (int other = 0; other < DEPTH; other++) begin
            if ((other != slot) && !u_rob.free_q[other] && (g_owner_q[other] == g_owner_q[slot])) begin
              assert (g_index_q[other] != g_index_q[slot]);
            end
          end
          if (busy_q && (g_owner_q[slot] == u_rob.burst_q)) begin
            assert (g_index_q[slot] < index_q);
          end
        end
        assert (!u_rob.head_q[slot] || g_live_q[slot]);

        // Live bursts
        if (g_live_q[slot]) begin
          assert (!u_rob.free_q[slot]);
          assert (u_rob.err_q[slot] == g_err_q[slot]);
          assert (u_rob.last0_q[slot] == (g_len_q[slot] == '0));
          assert (!g_err_q[slot] || (g_lines_m1_q[slot] == '0));
          assert (age(SlotW'(slot)) < live_count[g_id_q[slot]]);
          assert (u_rob.is_tail_q[slot] == (g_seq_q[slot] == g_created_q[g_id_q[slot]] - 1'b1));
          if (u_rob.is_tail_q[slot]) begin
            assert (u_rob.link_q[slot] == LinkW'(g_id_q[slot]));
          end else begin
            assert (g_live_q[next_slot(slot)]);
            assert (g_id_q[next_slot(slot)] == g_id_q[slot]);
            assert (g_seq_q[next_slot(slot)] == g_seq_q[slot] + 1'b1);
          end
          if (u_rob.head_q[slot]) assert (age(SlotW'(slot)) == '0);
          if (u_rob.head_q[slot]) assert (!current[slot]);
          if ((age(SlotW'(slot)) == '0) && !current[slot]) assert (u_rob.head[slot]);
          for (int other = 0; other < DEPTH; other++) begin
            if ((other != slot) && g_live_q[other] && (g_id_q[other] == g_id_q[slot])) begin
              assert (g_seq_q[other] != g_seq_q[slot]);
            end
          end
          if (!(busy_q && (u_rob.burst_q == SlotW'(slot)))) begin
            assert (desc_len[slot] == 8'(g_len_q[slot]));
            assert (desc_id[slot] == g_id_q[slot]);
            for (int beat = 0; beat < 4; beat++) begin
              if ((2'(beat) <= g_len_q[slot]) && line_open[slot][beat]) begin
                assert (!u_rob.free_q[desc_slot[slot][beat]]);
                assert (g_owner_q[desc_slot[slot][beat]] == SlotW'(slot));
                assert (g_index_q[desc_slot[slot][beat]] == g_beat_line_q[slot][beat]);
              end else begin
                assert (desc_slot[slot][beat] == SlotW'(slot));
              end
            end
          end
        end
      end

      // Shapes of live bursts
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (g_live_q[slot] && !g_err_q[slot]) begin
          assert (32'(g_lines_m1_q[slot]) < MAX_LINES);
          assert (g_beat_line_q[slot][0] == 2'd0);
          assert (g_beat_line_q[slot][g_len_q[slot]] == g_lines_m1_q[slot]);
          for (int beat = 1; beat < 4; beat++) begin
            if (2'(beat) <= g_len_q[slot]) begin
              assert ((g_beat_line_q[slot][beat] == g_beat_line_q[slot][beat-1])
                      || (g_beat_line_q[slot][beat] == g_beat_line_q[slot][beat-1] + 2'd1));
            end
          end
        end
        if (g_live_q[slot] && g_err_q[slot]) begin
          assert (g_beat_line_q[slot] == '0);
        end
      end
      for (int id = 0; id < 2; id++) begin
        assert (live_count[id] == g_created_q[id] - g_fin_q[id]);
        assert (open_q[id] == CountW'(live_count[id])
                + CountW'(u_rob.r_valid_q && u_rob.r_last_q && (r_gid_q == 1'(id))));
      end

      // Burst being allocated
      assert (u_rob.busy_q == busy_q);
      if (busy_q) begin
        assert (g_live_q[u_rob.burst_q]);
        assert (g_id_q[u_rob.burst_q] == cur_id_q);
        assert (g_len_q[u_rob.burst_q] == cur_len_q);
        assert (g_err_q[u_rob.burst_q] == cur_err_q);
        assert (g_lines_m1_q[u_rob.burst_q] == cur_lines_m1_q);
        assert (g_beat_line_q[u_rob.burst_q] == cur_beat_line_q);
        assert (cur_watched_q == (w_armed_q && !w_fin_q && (w_slot_q == u_rob.burst_q)));
        assert (index_q != '0);
        assert (index_q <= cur_lines_m1_q);
        for (int line = 0; line < 4; line++) begin
          if (2'(line) < index_q) begin
            assert (!u_rob.free_q[u_rob.line_slot_q[line]]);
            assert (g_owner_q[u_rob.line_slot_q[line]] == u_rob.burst_q);
            assert (g_index_q[u_rob.line_slot_q[line]] == 2'(line));
          end
        end
      end else begin
        assert (index_q == '0);
      end

      // Start candidates: each is a burst that may start, and the successor
      // of a finish is the oldest burst of its ID and waits only while the R
      // channel is idle
      if (u_rob.pick_valid_q) assert (u_rob.eligible[u_rob.pick_slot_q]);
      if (u_rob.recent_valid_q) assert (u_rob.eligible[u_rob.recent_slot_q]);
      if (u_rob.chain_valid_q) begin
        assert (g_live_q[u_rob.chain_slot_q]);
        assert (age(u_rob.chain_slot_q) == '0);
        assert (!u_rob.cur_valid_q);
      end

      // Burst on the R channel
      if (u_rob.cur_valid_q) begin
        assert (g_live_q[u_rob.cur_slot_q]);
        assert (!u_rob.head_q[u_rob.cur_slot_q]);
        assert (!(busy_q && (u_rob.burst_q == u_rob.cur_slot_q)));
        assert (age(u_rob.cur_slot_q) == '0);
        assert (u_rob.cur_err_q == g_err_q[u_rob.cur_slot_q]);
        assert (u_rob.cur_beat_q != '0);
        assert (u_rob.cur_beat_q <= 8'(g_len_q[u_rob.cur_slot_q]));
        assert (u_rob.desc_rd_raw == u_rob.u_desc_ram.array_q[u_rob.cur_slot_q]);
        for (int beat = 0; beat < 4; beat++) begin
          if ((8'(beat) < u_rob.cur_beat_q) && line_open[u_rob.cur_slot_q][beat]) begin
            assert (u_rob.present_q[desc_slot[u_rob.cur_slot_q][beat]]);
          end
        end
        assert (r_gid_q == g_id_q[u_rob.cur_slot_q]);
        assert (u_rob.rob_r_id_o == r_gid_q);
        if (u_rob.r_valid_q) begin
          assert (!u_rob.r_last_q);
          assert (32'(r_beat_q) + 1 == 32'(u_rob.cur_beat_q));
          assert (r_tag_q == (w_armed_q && !w_fin_q && (w_slot_q == u_rob.cur_slot_q)));
        end
        if (w_armed_q && !w_fin_q && (w_slot_q == u_rob.cur_slot_q)) begin
          assert (32'(w_beat_q) + 32'(u_rob.r_valid_q) == 32'(u_rob.cur_beat_q));
        end
      end
      if (u_rob.r_valid_q && !u_rob.r_last_q) assert (u_rob.cur_valid_q);

      // R output register
      if (u_rob.r_valid_q) begin
        assert (u_rob.rob_r_id_o == r_gid_q);
        if (u_rob.r_zero_q) assert (!r_tag_q);
        if (!u_rob.r_zero_q && u_rob.r_bypass_q) assert (u_rob.bypass_data_q == r_tag_q);
        if (!u_rob.r_zero_q && !u_rob.r_bypass_q) begin
          assert (u_rob.u_data_ram.rdata_q == {kn_pkg::KN_RESP_OKAY, r_tag_q});
        end
        if (!u_rob.r_zero_q && u_rob.r_bypass_q) begin
          assert (u_rob.bypass_resp_q == kn_pkg::KN_RESP_OKAY);
        end
        if (r_tag_q) begin
          assert (w_armed_q && !w_done_q);
          assert (r_gid_q == w_id_q);
          assert (u_rob.rob_r_resp_o == kn_pkg::KN_RESP_OKAY);
          assert (r_beat_q == w_beat_q);
          assert (u_rob.r_last_q == (r_beat_q == w_len_q));
          assert (w_older_q == '0);
        end
        if (u_rob.r_last_q && !r_tag_q && w_armed_q && !w_fin_q) assert (w_beat_q == '0);
      end

      // Watched burst
      if (w_armed_q && !w_fin_q) begin
        assert (g_live_q[w_slot_q]);
        assert (g_id_q[w_slot_q] == w_id_q);
        assert (g_len_q[w_slot_q] == w_len_q);
        assert (!g_err_q[w_slot_q]);
        assert (w_older_q == CountW'(older_live) + CountW'(u_rob.r_valid_q && u_rob.r_last_q
                && !r_tag_q && (r_gid_q == w_id_q)));
        if (!current[w_slot_q]) assert (w_beat_q == '0);
        if (!current[w_slot_q] && u_rob.r_valid_q) assert (!r_tag_q);
      end
      if (w_armed_q && w_fin_q && !w_done_q) begin
        assert (u_rob.r_valid_q && r_tag_q && u_rob.r_last_q);
      end
      if (!w_armed_q) begin
        assert (!w_fin_q && !w_in_q && !w_done_q && (w_beat_q == '0));
      end
      if (w_done_q) assert (w_fin_q && !w_in_q);
      assert (w_in_q == (w_armed_q && !w_done_q && (w_beat_q != '0)));
      if (w_in_q && !u_rob.r_valid_q) begin
        assert (u_rob.cur_valid_q && (u_rob.cur_slot_q == w_slot_q));
      end
      if (w_in_q && u_rob.r_valid_q) assert (r_tag_q);
    end
  end
`endif

endmodule
