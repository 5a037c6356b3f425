// Read reorder buffer of one port.
//
// Every line request owns a slot. A burst is named by the slot of its first
// line, and the bursts of one ARID form a list through link_q, which a new
// burst joins by comparing its ARID with the live tails. A burst starts at the
// head of its ID, complete and with its first line present, owns the R channel
// until its last beat, and at its finish registers the next burst of the ID as
// the successor. Bursts waiting in the RAM start from registered candidates
// (the round-robin pick, the successor and the last arrival), and a first line
// that arrives while none waits goes straight into the R output register.
module kn_rob
  import kn_pkg::*;
#(
    parameter int unsigned DEPTH = KN_ROB_DEPTH,
    parameter int unsigned ID_W = KN_ID_W,
    parameter int unsigned DATA_W = KN_DATA_W,
    // Most line requests one burst can reserve
    parameter int unsigned MAX_LINES = KN_BEATS_MAX,
    localparam int unsigned SlotW = $clog2(DEPTH),
    localparam int unsigned LenW = 8,
    localparam int unsigned LreqW = $clog2(KN_BEATS_MAX),
    localparam int unsigned RsvW = $clog2(KN_BEATS_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot reservation at AR acceptance
    input  logic            split_rob_rsv_valid_i,
    input  logic [RsvW-1:0] split_rob_rsv_lines_i,
    output logic            rob_split_rsv_ready_o,

    // One slot per line request, in order
    input  logic                               split_rob_alloc_valid_i,
    input  logic                               split_rob_alloc_first_i,
    input  logic                               split_rob_alloc_last_i,
    input  logic                               split_rob_alloc_err_i,
    input  logic [        ID_W-1:0]            split_rob_alloc_id_i,
    input  logic [        LenW-1:0]            split_rob_alloc_len_i,
    input  logic [       LreqW-1:0]            split_rob_alloc_index_i,
    input  logic [KN_BEATS_MAX-1:0][LreqW-1:0] split_rob_alloc_beat_line_i,
    output logic [       SlotW-1:0]            rob_split_alloc_slot_o,

    // Line responses from the response buffers
    input logic                  buf_rob_valid_i,
    input logic     [ SlotW-1:0] buf_rob_slot_i,
    input kn_resp_e              buf_rob_resp_i,
    input logic     [DATA_W-1:0] buf_rob_data_i,

    // R channel
    output logic                  rob_r_valid_o,
    input  logic                  rob_r_ready_i,
    output logic     [  ID_W-1:0] rob_r_id_o,
    output logic     [DATA_W-1:0] rob_r_data_o,
    output kn_resp_e              rob_r_resp_o,
    output logic                  rob_r_last_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  localparam int unsigned LinkW = (ID_W > SlotW) ? ID_W : SlotW;
  localparam int unsigned LineW = $bits(kn_resp_e) + DATA_W;

  typedef struct packed {
    logic [ID_W-1:0]                    id;
    logic [LenW-1:0]                    len;
    logic [KN_BEATS_MAX-1:0][SlotW-1:0] beat_slot;
  } desc_t;

  localparam int unsigned DescW = $bits(desc_t);

  // Per-slot state. head_q, err_q, last0_q, is_tail_q and link_q are only
  // meaningful on the first slot of a burst. head_q is set once every older
  // burst of the ID has left and cleared when the burst starts. In the cycle
  // after its predecessor finishes, a burst is the head through the successor
  // register and head_q follows one cycle later. link_q holds
  // the ARID while the burst is the tail of its ID, which is all the compare
  // needs, and the slot of the next burst of the ID once that one is linked.
  // The ARID for the R channel comes from the descriptor.
  logic     [       DEPTH-1:0]            free_q;
  logic     [       DEPTH-1:0]            present_q;
  logic     [       DEPTH-1:0]            head_q;
  logic     [       DEPTH-1:0]            chain_head;
  logic     [       DEPTH-1:0]            head;
  logic     [       DEPTH-1:0]            err_q;
  logic     [       DEPTH-1:0]            last0_q;
  logic     [       DEPTH-1:0]            is_tail_q;
  logic     [       DEPTH-1:0][LinkW-1:0] link_q;
  logic     [       SlotW-1:0]            next_slot;
  logic                                   fin_linked;

  // Burst being allocated; it is incomplete until its last line request
  logic                                   busy_q;
  logic     [       SlotW-1:0]            burst_q;
  logic     [       DEPTH-1:0]            incomplete;
  logic     [KN_BEATS_MAX-1:0][SlotW-1:0] line_slot_q;
  logic     [KN_BEATS_MAX-1:0][SlotW-1:0] line_slot;
  logic     [       SlotW-1:0]            alloc_slot;
  logic     [       SlotW-1:0]            burst_slot;
  logic                                   create;
  logic     [       DEPTH-1:0]            tail_match;
  logic                                   pred_live;
  desc_t                                  desc_wr;

  // Burst on the R channel
  logic                                   cur_valid_q;
  logic     [       SlotW-1:0]            cur_slot_q;
  logic     [        LenW-1:0]            cur_beat_q;
  logic                                   cur_err_q;
  desc_t                                  desc_rd;
  logic     [       DescW-1:0]            desc_rd_raw;
  logic     [       SlotW-1:0]            cur_beat_slot;
  logic     [       LreqW-1:0]            cur_next_beat;
  logic     [       SlotW-1:0]            cur_next_slot;
  logic                                   cur_ready;
  logic                                   cur_issue;
  logic                                   cur_last;
  logic                                   line_done;

  // Start of a burst
  logic                                   issue_en;
  logic     [       DEPTH-1:0]            eligible;
  logic     [       DEPTH-1:0]            pick_req;
  logic     [       DEPTH-1:0]            start_gnt;
  logic     [       SlotW-1:0]            gnt_slot;
  logic                                   bypass_ok;
  logic                                   start_idle;
  logic                                   start_ram;
  logic                                   start_bypass;
  logic                                   start;
  logic     [       SlotW-1:0]            start_slot;

  // Start candidates, all from registered state
  logic                                   pick_valid_q;
  logic     [       SlotW-1:0]            pick_slot_q;
  logic                                   pick_take;
  logic                                   chain_valid_q;
  logic     [       SlotW-1:0]            chain_slot_q;
  logic                                   chain_ok;
  logic                                   recent_valid_q;
  logic     [       SlotW-1:0]            recent_slot_q;
  logic                                   recent_load;
  logic                                   ram_candidate;
  logic     [       SlotW-1:0]            ram_slot;
  logic     [       DEPTH-1:0]            ram_candidate_mask;

  // Finish of a burst, and of a later line of the current burst
  logic                                   fin_valid;
  logic     [       SlotW-1:0]            fin_slot;
  logic     [       DEPTH-1:0]            fin_first;
  logic     [       DEPTH-1:0]            line_free;
  logic     [       DEPTH-1:0]            fin_free;

  logic     [      CountW-1:0]            rsv_count_q;

  // R output register
  logic                                   r_valid_q;
  logic                                   r_last_q;
  logic                                   r_bypass_q;
  logic                                   r_zero_q;
  kn_resp_e                               bypass_resp_q;
  logic     [      DATA_W-1:0]            bypass_data_q;
  logic     [      DATA_W-1:0]            ram_rdata;
  logic     [             1:0]            ram_rresp;
  logic     [       LineW-1:0]            ram_wdata;
  logic     [       LineW-1:0]            ram_rline;
  logic                                   ram_re;
  logic     [       SlotW-1:0]            ram_raddr;

  // Free slot, lowest first
  always_comb begin
    alloc_slot = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (free_q[slot]) alloc_slot = SlotW'(slot);
    end
  end

  assign rob_split_alloc_slot_o = alloc_slot;

  // Allocation and linking
  assign create = split_rob_alloc_valid_i && split_rob_alloc_first_i;
  assign burst_slot = split_rob_alloc_first_i ? alloc_slot : burst_q;

  // Live tail of the same ID
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      tail_match[slot] = is_tail_q[slot] && !free_q[slot]
          && (link_q[slot] == LinkW'(split_rob_alloc_id_i));
    end
  end

  assign pred_live = (tail_match != '0);

  always_comb begin
    line_slot = line_slot_q;
    line_slot[split_rob_alloc_index_i] = alloc_slot;
    desc_wr.id = split_rob_alloc_id_i;
    desc_wr.len = split_rob_alloc_len_i;
    for (int unsigned beat = 0; beat < KN_BEATS_MAX; beat++) begin
      if (LenW'(beat) <= split_rob_alloc_len_i) begin
        desc_wr.beat_slot[beat] = line_slot[split_rob_alloc_beat_line_i[beat]];
      end else begin
        desc_wr.beat_slot[beat] = burst_slot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      burst_q <= '0;
      line_slot_q <= '0;
    end else if (split_rob_alloc_valid_i) begin
      busy_q <= !split_rob_alloc_last_i;
      burst_q <= burst_slot;
      line_slot_q <= line_slot;
    end
  end

  always_comb begin
    incomplete = '0;
    incomplete[burst_q] = busy_q;
  end

  // Eligible bursts
  assign issue_en = !r_valid_q || rob_r_ready_i;
  assign eligible = head & present_q & ~incomplete;

  // Head bits, with the successor of the last finish
  always_comb begin
    chain_head = '0;
    chain_head[chain_slot_q] = chain_valid_q;
  end

  assign head = head_q | chain_head;

  // Candidates in priority order: the pick, the successor of the last finish,
  // the last arrival. The successor and the arrival are checked on their own
  // slot, so a burst that became eligible in the cycle before still starts
  // without a gap.
  assign chain_ok = chain_valid_q && present_q[chain_slot_q]
      && !(busy_q && (burst_q == chain_slot_q));
  assign ram_candidate = pick_valid_q || chain_ok || recent_valid_q;

  always_comb begin
    if (pick_valid_q) begin
      ram_slot = pick_slot_q;
    end else if (chain_ok) begin
      ram_slot = chain_slot_q;
    end else begin
      ram_slot = recent_slot_q;
    end
  end

  always_comb begin
    ram_candidate_mask = '0;
    ram_candidate_mask[ram_slot] = ram_candidate;
  end

  // The pick for the next cycle. The candidate that may start now is left
  // out, so no slot is picked while it starts.
  assign pick_req  = eligible & ~ram_candidate_mask;
  assign pick_take = !pick_valid_q || start_ram;

  kn_rr_arb #(
      .N(DEPTH)
  ) u_start_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pick_req),
      .gnt_o   (start_gnt),
      .accept_i(pick_take)
  );

  always_comb begin
    gnt_slot = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (start_gnt[slot]) gnt_slot |= SlotW'(slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (pick_take) begin
      pick_valid_q <= (start_gnt != '0);
      pick_slot_q  <= gnt_slot;
    end
  end

  // Start: a candidate through the RAM, else a line that arrives now
  assign bypass_ok = buf_rob_valid_i
      && (head_q[buf_rob_slot_i] || (chain_valid_q && (chain_slot_q == buf_rob_slot_i)))
      && !(busy_q && (burst_q == buf_rob_slot_i));
  assign start_idle = !cur_valid_q && issue_en;
  assign start_ram = start_idle && ram_candidate;
  assign start_bypass = start_idle && !ram_candidate && bypass_ok;
  assign start = start_ram || start_bypass;
  assign start_slot = ram_candidate ? ram_slot : buf_rob_slot_i;

  // Successor and arrival candidates. Both hold while nothing starts. No
  // burst finishes while the successor holds, because it is only set after a
  // finish, which leaves the R channel idle.
  assign recent_load = start || !recent_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q  <= 1'b0;
      chain_slot_q   <= '0;
      recent_valid_q <= 1'b0;
      recent_slot_q  <= '0;
    end else begin
      if (fin_valid) begin
        chain_valid_q <= !is_tail_q[fin_slot] || fin_linked;
        chain_slot_q  <= fin_linked ? alloc_slot : next_slot;
      end else if (start) begin
        chain_valid_q <= 1'b0;
      end
      if (recent_load) begin
        recent_valid_q <= bypass_ok && !start_bypass;
        recent_slot_q  <= buf_rob_slot_i;
      end
    end
  end

  // Later beats of the current burst
  assign desc_rd = desc_t'(desc_rd_raw);
  assign cur_beat_slot = cur_err_q ? cur_slot_q : desc_rd.beat_slot[cur_beat_q[LreqW-1:0]];
  assign cur_next_beat = cur_beat_q[LreqW-1:0] + 1'b1;
  assign cur_next_slot = desc_rd.beat_slot[cur_next_beat];
  assign cur_ready = cur_err_q || present_q[cur_beat_slot];
  assign cur_issue = cur_valid_q && issue_en && cur_ready;
  assign cur_last = (cur_beat_q == desc_rd.len);

  // A later line's slot is free once its last beat leaves; the first slot
  // carries the burst and stays until the burst finishes
  assign line_done = cur_issue && !cur_err_q && (cur_beat_slot != cur_slot_q)
      && (cur_last || (cur_next_slot != cur_beat_slot));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_slot_q  <= '0;
      cur_beat_q  <= '0;
      cur_err_q   <= 1'b0;
    end else if (start && !last0_q[start_slot]) begin
      cur_valid_q <= 1'b1;
      cur_slot_q  <= start_slot;
      cur_beat_q  <= LenW'(1);
      cur_err_q   <= err_q[start_slot];
    end else if (cur_issue) begin
      cur_valid_q <= !cur_last;
      cur_beat_q  <= cur_beat_q + 1'b1;
    end
  end

  // Finish: free the first slot and register the next burst of the ID
  assign fin_valid  = (start && last0_q[start_slot]) || (cur_issue && cur_last);
  assign fin_slot   = start ? start_slot : cur_slot_q;
  assign next_slot  = SlotW'(link_q[fin_slot]);

  // A tail that finishes can be linked to in the same cycle, and the new
  // burst is then its successor. This keeps the finish off the tail compare.
  assign fin_linked = create && tail_match[fin_slot];

  always_comb begin
    fin_first = '0;
    line_free = '0;
    fin_first[fin_slot] = fin_valid;
    line_free[cur_beat_slot] = line_done;
  end

  assign fin_free = fin_first | line_free;

  // Reservation count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_count_q <= CountW'(DEPTH);
    end else if (split_rob_rsv_valid_i || fin_valid || line_done) begin
      rsv_count_q <= rsv_count_q - (split_rob_rsv_valid_i ? CountW'(split_rob_rsv_lines_i) : '0)
          + CountW'(fin_valid) + CountW'(line_done);
    end
  end

  assign rob_split_rsv_ready_o = (rsv_count_q >= CountW'(MAX_LINES));

  // Slot flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      present_q <= '0;
      head_q <= '0;
      is_tail_q <= '0;
    end else begin
      free_q <= free_q | fin_free;
      if (split_rob_alloc_valid_i) begin
        free_q[alloc_slot] <= 1'b0;
        present_q[alloc_slot] <= split_rob_alloc_err_i;
        is_tail_q[alloc_slot] <= split_rob_alloc_first_i;
      end
      if (buf_rob_valid_i) begin
        present_q[buf_rob_slot_i] <= 1'b1;
      end

      // The successor's head bit is set a cycle after the finish, which
      // keeps the link read off the path into head_q. A successor that
      // starts in that cycle is cleared.
      if (chain_valid_q) begin
        head_q[chain_slot_q] <= 1'b1;
      end
      if (start) begin
        head_q[start_slot] <= 1'b0;
      end

      if (create) begin
        head_q[alloc_slot] <= !pred_live;
      end
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (create && tail_match[slot]) begin
          is_tail_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Slot payload
  always_ff @(posedge clk_i) begin
    if (create) begin
      link_q[alloc_slot]  <= LinkW'(split_rob_alloc_id_i);
      err_q[alloc_slot]   <= split_rob_alloc_err_i;
      last0_q[alloc_slot] <= (split_rob_alloc_len_i == '0);
    end
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (create && tail_match[slot]) begin
        link_q[slot] <= LinkW'(alloc_slot);
      end
    end
  end

  // Descriptors, written with the last line and read at start
  kn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DescW)
  ) u_desc_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (split_rob_alloc_valid_i && split_rob_alloc_last_i),
      .waddr_i   (burst_slot),
      .wdata_i   (desc_wr),
      .re_i      (start),
      .raddr_i   (start_slot),
      .rdata_o   (desc_rd_raw)
  );

  // Lines with their responses. The RAM read register is the R data and RRESP
  // register: a slot is read only when its beat is issued, and the read output
  // holds until the next read.
  assign ram_re = start_ram || (cur_issue && !cur_err_q);
  assign ram_raddr = start_ram ? ram_slot : cur_beat_slot;
  assign ram_wdata = {buf_rob_resp_i, buf_rob_data_i};
  assign {ram_rresp, ram_rdata} = ram_rline;

  kn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(LineW)
  ) u_data_ram (
      .clk_i     (clk_i),
      .pwr_down_i(1'b0),
      .we_i      (buf_rob_valid_i),
      .waddr_i   (buf_rob_slot_i),
      .wdata_i   (ram_wdata),
      .re_i      (ram_re),
      .raddr_i   (ram_raddr),
      .rdata_o   (ram_rline)
  );

  // R output register. A burst answered at the port returns zero data with
  // SLVERR on every beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q  <= 1'b0;
      r_last_q   <= 1'b0;
      r_bypass_q <= 1'b0;
      r_zero_q   <= 1'b0;
    end else if (issue_en) begin
      r_valid_q <= start || cur_issue;
      if (start) begin
        r_last_q   <= last0_q[start_slot];
        r_bypass_q <= start_bypass;
        r_zero_q   <= err_q[start_slot];
      end else if (cur_issue) begin
        r_last_q   <= cur_last;
        r_bypass_q <= 1'b0;
        r_zero_q   <= cur_err_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_bypass) begin
      bypass_resp_q <= buf_rob_resp_i;
      bypass_data_q <= buf_rob_data_i;
    end
  end

  assign rob_r_valid_o = r_valid_q;
  // The beat in the R register always belongs to the burst that started last,
  // whose descriptor the RAM output still holds
  assign rob_r_id_o = desc_rd.id;
  assign rob_r_resp_o = r_zero_q ? KN_RESP_SLVERR
      : (r_bypass_q ? bypass_resp_q : kn_resp_e'(ram_rresp));
  assign rob_r_last_o = r_last_q;
  assign rob_r_data_o = r_zero_q ? '0 : (r_bypass_q ? bypass_data_q : ram_rdata);

endmodule
