// Proof harness of smp_l1: event order, no loss or duplication, busy before a refusal, and progress.
module smp_l1_fv #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
) (
    input logic clk_sys,
    input logic tim_l1a,
    input logic tim_ecr,
    input logic ro_tready,
    input logic [3:0] start_phase,
    input logic [31:0] rbus_wdata,
    input logic [31:0] rbus_wmask,
    input logic rbus_l1_wr
);

  localparam int RB = (NUM_BARREL + NUM_ENDCAP > 64) ? 11 : 10;  // beats per record
  localparam logic [1:0] KIND_HEADER = 2'd0;

  // RESET AND TIMING
  // Reset in the first cycle, then a running timing unit whose first strobe
  // comes at a free phase. The start phase is sampled once.
  logic rst_sys_n = 1'b0;
  logic tim_run = 1'b0;
  logic [3:0] tim_phase = 4'd0;

  always @(posedge clk_sys) begin
    rst_sys_n <= 1'b1;
    if (rst_sys_n) begin
      if (!tim_run) begin
        tim_run <= 1'b1;
        tim_phase <= (start_phase > 4'd10) ? 4'd10 : start_phase;
      end else begin
        tim_phase <= (tim_phase == 4'd10) ? 4'd0 : tim_phase + 4'd1;
      end
    end
  end

  wire tim_strobe = tim_run && tim_phase == 4'd0;
  wire tim_last = tim_run && tim_phase == 4'd10;
  wire [63:0] ro_tdata;
  wire ro_tvalid;
  wire ro_tlast;
  wire busy;
  wire [31:0] rbus_l1_rdata;
  wire rbus_l1_refuse;
  wire [3:0] l1_irq;

  // Record inputs are constant because the record stub ignores them. Only
  // L1_CFG is written, the other registers do not reach the readout.
  smp_l1 #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .XING_AW(3)
  ) u_dut (
      .clk_sys(clk_sys),
      .rst_sys_n(rst_sys_n),
      .tim_run(tim_run),
      .tim_strobe(tim_strobe),
      .tim_last(tim_last),
      .tim_phase(tim_phase),
      .tim_bc(12'd0),
      .tim_l1a(tim_l1a && rst_sys_n),
      .tim_ecr(tim_ecr && rst_sys_n),
      .cfg_orbit_len(12'd3564),
      .cfg_trig_age(12'd0),
      .srt_top_rec_q('0),
      .mlt_count_q('0),
      .dec_used_q('0),
      .xch_used('0),
      .spy_playback(1'b0),
      .rbus_addr(10'd0),
      .rbus_wdata(rbus_wdata),
      .rbus_wmask(rbus_wmask),
      .rbus_l1_wr(rbus_l1_wr && rst_sys_n),
      .rbus_l1_rdata(rbus_l1_rdata),
      .rbus_l1_refuse(rbus_l1_refuse),
      .l1_irq(l1_irq),
      .ro_tdata(ro_tdata),
      .ro_tvalid(ro_tvalid),
      .ro_tready(ro_tready),
      .ro_tlast(ro_tlast),
      .busy(busy)
  );

  // REFERENCE
  // Stored events and accepted event numbers kept from the rules alone. The
  // shadow holds the low four bits of the event number of each accepted
  // event, indexed by a count of accepts.
  logic on;
  logic seen;
  logic [3:0] stored;
  logic last_xfer;
  logic busy_before;
  logic [3:0] evn;
  logic [3:0] shadow[0:7];
  logic [3:0] sh_wr;
  logic [3:0] sh_rd;
  logic in_event;
  logic [5:0] beats;
  logic [5:0] event_beats;

  wire arrive = rst_sys_n && tim_l1a && on && !seen;
  wire refuse = arrive && stored == 4'd8;
  wire accept = arrive && stored != 4'd8;
  wire xfer = rst_sys_n && ro_tvalid && ro_tready;
  wire header = xfer && !in_event;
  wire [3:0] evn_base = tim_ecr ? 4'd0 : evn;

  always @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      on <= 1'b0;
      seen <= 1'b0;
      stored <= 4'd0;
      last_xfer <= 1'b0;
      busy_before <= 1'b1;
      evn <= 4'd0;
      sh_wr <= 4'd0;
      sh_rd <= 4'd0;
      in_event <= 1'b0;
      beats <= 6'd0;
      event_beats <= 6'd0;
    end else begin
      if (tim_strobe) on <= 1'b1;
      if (tim_strobe) seen <= 1'b0;
      else if (tim_l1a && on) seen <= 1'b1;
      stored <= stored + {3'd0, accept} - {3'd0, last_xfer};
      last_xfer <= xfer && ro_tlast;
      busy_before <= busy;
      evn <= evn_base + {3'd0, arrive};
      if (accept) begin
        shadow[sh_wr[2:0]] <= evn_base;
        sh_wr <= sh_wr + 4'd1;
      end
      if (header) begin
        sh_rd <= sh_rd + 4'd1;
        event_beats <= 6'd1 + 6'(ro_tdata[37:36]) * 6'(RB);
      end
      if (xfer) begin
        in_event <= !ro_tlast;
        beats <= ro_tlast ? 6'd0 : beats + 6'd1;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      // no refusal unless busy was high in the cycle before
      a_busy_before_full : assert (!refuse || busy_before);

      // headers leave in L1A order, one per accepted event
      a_no_spurious : assert (!header || sh_rd != sh_wr);
      a_order : assert (!header || ro_tdata[3:0] == shadow[sh_rd[2:0]]);
      a_window : assert (!header || ro_tdata[37:36] != 2'd0);

      // the last beat is exactly the end of the window
      a_last_beat : assert (!(xfer && in_event) || (ro_tlast == (beats + 6'd1 == event_beats)));
      a_header_not_last : assert (!header || !ro_tlast);

      // nothing stored is dropped
      a_stored_bound : assert (stored <= 4'd8);
      a_shadow_bound : assert (4'(sh_wr - sh_rd) <= stored);
      a_stored_match : assert (u_dut.l1_stored_q == stored);
    end
  end

  // REACHABILITY
  // A refusal needs nine crossings of L1As, so its cover holds the stream
  // and the register bus still to keep the search short.
`ifdef COVER_FULL
  always @(posedge clk_sys) begin
    assume (!ro_tready && !rbus_l1_wr);
    if (rst_sys_n) begin
      c_refuse : cover (refuse);
    end
  end
`else
  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      c_header : cover (header && ro_tdata[37:36] == 2'd2);
      c_last : cover (xfer && ro_tlast && sh_rd == 4'd2);
    end
  end
`endif

  // DUT STATE
  wire [3:0] wr_ptr = u_dut.l1_wr_ptr_q;
  wire [3:0] copy_ptr = u_dut.l1_copy_ptr_q;
  wire [3:0] rd_ptr = u_dut.l1_rd_ptr_q;
  wire [3:0] in_fifo = wr_ptr - rd_ptr;
  wire [1:0] head_win = u_dut.l1_desc_q[rd_ptr[2:0]][37:36];
  wire [3:0] head_evn = u_dut.l1_desc_q[rd_ptr[2:0]][3:0];
  wire [1:0] copy_win = u_dut.l1_desc_q[copy_ptr[2:0]][37:36];

  wire [2:0] ent_valid = u_dut.u_ro.ro_valid_q;
  wire [2:0] ent_last = u_dut.u_ro.ro_last_q;
  wire [63:0] ent_data[3] = '{u_dut.u_ro.ro_data0_q, u_dut.u_ro.ro_data1_q, u_dut.u_ro.ro_data2_q};
  wire fly = u_dut.u_ro.ro_fly_q;
  wire fly_last = u_dut.u_ro.ro_fly_last_q;
  wire fly_header = u_dut.u_ro.ro_fly_kind_q == KIND_HEADER;
  wire issue_header = u_dut.u_ro.ro_header_q;
  wire [5:0] issue_pos = 6'd1 + 6'(u_dut.u_ro.ro_rec_q) * 6'(RB) + 6'(u_dut.u_ro.ro_beat_q);

  // Beats held in the output queue, oldest first: the taken entries, then
  // the one in flight. An event has more beats than the queue holds, so at
  // most one event boundary lies inside it.
  wire [1:0] taken = 2'(ent_valid[0]) + 2'(ent_valid[1]) + 2'(ent_valid[2]);
  wire [2:0] held = 3'(taken) + 3'(fly);
  wire [5:0] out_pos = in_event ? beats : 6'd0;
  wire [5:0] out_event_beats = in_event ? event_beats : 6'd1 + 6'(ent_data[0][37:36]) * 6'(RB);
  wire [5:0] head_event_beats = 6'd1 + 6'(head_win) * 6'(RB);

  logic [3:0] held_valid;
  logic [3:0] held_last;
  logic [3:0] held_header;
  logic [3:0] held_after_last;  // a last beat is held ahead of this one
  logic [2:0] held_lasts;
  logic [2:0] held_headers;
  logic [2:0] after_boundary;
  logic youngest_last;

  always_comb begin
    held_lasts = 3'd0;
    held_headers = 3'd0;
    after_boundary = held;
    youngest_last = 1'b0;
    for (int k = 0; k < 4; k++) begin
      held_valid[k] = (k < 3 && 2'(k) < taken) || (3'(k) == 3'(taken) && fly);
      held_last[k] = (k < 3 && 2'(k) < taken) ? ent_last[k] : fly_last;
      held_header[k] = (k == 0) ? !in_event : held_last[k-1];
      held_after_last[k] = (k == 0) ? 1'b0 :
          held_after_last[k-1] || (held_valid[k-1] && held_last[k-1]);
      if (held_valid[k]) begin
        held_lasts = held_lasts + 3'(held_last[k]);
        held_headers = held_headers + 3'(held_header[k]);
        youngest_last = held_last[k];
        if (held_last[k]) after_boundary = held - 3'(k) - 3'd1;
      end
    end
  end

  // READOUT RATE
  // A copied beat left to issue while the copy does not write the data
  // memory is issued or finds the queue full, so two cycles later a beat is
  // offered.
  logic could_issue_d1;
  logic could_issue_d2;

  always @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      could_issue_d1 <= 1'b0;
      could_issue_d2 <= 1'b0;
    end else begin
      could_issue_d1 <= u_dut.l1_head_ready && !u_dut.l1_dm_wr;
      could_issue_d2 <= could_issue_d1;
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      a_rate : assert (!could_issue_d2 || ro_tvalid);
      i_rate : assert (!could_issue_d1 || fly || taken >= 2'd2);
    end
  end

  // INVARIANTS
  // Relations between the reference, the descriptor FIFO, the copy state and
  // the output stage that make the properties inductive.
  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      // timing and configuration
      i_phase : assert (tim_phase <= 4'd10 && (tim_run || tim_phase == 4'd0));
      i_on : assert (on == u_dut.l1_on_q && (tim_run || !on));
      i_seen : assert (seen == u_dut.l1_seen_q && (seen || !u_dut.l1_copy_next_q));
      i_cfg : assert (u_dut.l1_thr_q != 3'd0 && u_dut.l1_win_q != 2'd0 &&
                      u_dut.l1_act_win_q != 2'd0);

      // counts
      i_evn : assert (evn == u_dut.l1_evn_q[3:0]);
      i_last_xfer : assert (last_xfer == u_dut.l1_last_xfer_q);
      i_busy : assert (stored < 4'd7 || u_dut.l1_busy_q);
      i_busy_before : assert (stored != 4'd8 || busy_before);
      i_stored : assert (stored == in_fifo + 4'(held_lasts) + 4'(last_xfer));

      // descriptor FIFO and copy
      i_push : assert (sh_wr == wr_ptr && in_fifo <= 4'd8);
      i_copy_count : assert (4'(wr_ptr - copy_ptr) == 4'(u_dut.l1_copy_q) +
                             4'(u_dut.l1_copy_next_q) && 4'(wr_ptr - copy_ptr) <= in_fifo);
      i_copy_phase : assert (!u_dut.l1_copy_q ||
                             (tim_phase >= 4'd1 && tim_phase <= 4'd2 * copy_win + 4'd3));
      i_copy_stage : assert ((!u_dut.u_copy.l1_rd1_q || (u_dut.l1_copy_q && tim_phase >= 4'd3 &&
                                                         tim_phase <= 4'd2 * copy_win + 4'd2)) &&
                             (!u_dut.u_copy.l1_rd2_q || (u_dut.l1_copy_q && tim_phase >= 4'd4 &&
                                                         tim_phase <= 4'd2 * copy_win + 4'd3)));
      i_head_copied : assert (issue_header || rd_ptr != copy_ptr);

      // output queue
      i_stage : assert (!(ent_valid[2] && fly) && (ent_valid[0] || !ent_valid[1]) &&
                        (ent_valid[1] || !ent_valid[2]));
      i_fly_header : assert (!(fly && fly_header) || !fly_last);
      i_fly_kind : assert (!fly || fly_header == held_header[taken]);
      i_one_boundary : assert (held_lasts <= 3'd1);

      // headers
      i_headers : assert (4'(sh_rd + 4'(held_headers)) == 4'(rd_ptr + 4'(!issue_header)));
      i_read_range : assert (4'(sh_rd - rd_ptr) <= in_fifo);

      // beats
      i_event : assert (!in_event ? beats == 6'd0 : (beats != 6'd0 && beats < event_beats &&
                                      (held_lasts != 3'd0 || event_beats == head_event_beats)));
      i_event_len : assert (!in_event || event_beats == 6'(1 + RB) ||
                            event_beats == 6'(1 + 2 * RB) || event_beats == 6'(1 + 3 * RB));
      i_issue_idle : assert (!issue_header || youngest_last || (held == 3'd0 && !in_event));
      i_issue_pos : assert (issue_header || (!youngest_last &&
                                             u_dut.u_ro.ro_rec_q < head_win &&
                                             u_dut.u_ro.ro_beat_q < 4'(RB) &&
                                             issue_pos == 6'(after_boundary) +
                                             ((held_lasts == 3'd0) ? out_pos : 6'd0)));
    end
  end

  // Each held beat is last exactly at the end of its event, and a held
  // header carries the head descriptor.
  genvar k;
  for (k = 0; k < 4; k++) begin : g_held
    always @(posedge clk_sys) begin
      if (rst_sys_n) begin
        i_held_last : assert (!held_valid[k] || held_last[k] ==
                              (!held_header[k] && !held_after_last[k] &&
                               out_pos + 6'(k) + 6'd1 == out_event_beats));
      end
    end
  end

  for (k = 0; k < 3; k++) begin : g_entry
    always @(posedge clk_sys) begin
      if (rst_sys_n) begin
        i_held_header : assert (!(ent_valid[k] && held_header[k]) ||
                                (ent_data[k][3:0] == head_evn && ent_data[k][37:36] == head_win));
      end
    end
  end

  // Every descriptor in the FIFO has a legal window and carries the event
  // number of the reference.
  genvar slot;
  for (slot = 0; slot < 8; slot++) begin : g_slot
    wire live = {1'b0, 3'(slot - rd_ptr[2:0])} < in_fifo;

    always @(posedge clk_sys) begin
      if (rst_sys_n) begin
        i_desc : assert (!live || (u_dut.l1_desc_q[slot][37:36] != 2'd0 &&
                                   u_dut.l1_desc_q[slot][3:0] == shadow[slot]));
      end
    end
  end

  // PROGRESS
  // The progress proof watches the event in one free slot, which stands for
  // every slot. Its L1A was sampled at the port one cycle before tim_l1a, so
  // its age is 2 in the cycle after the accept. It stays covered while
  // ro_tready is high in every cycle from the accept on.
  `include "dv/checkers/smp_l1_bound.svh"

  localparam int WINDOW = 3;  // largest window, which gives the bound
  localparam int BOUND = l1_bound(WINDOW, RB);
  localparam int FREE = 11 - 2 * WINDOW;  // cycles of a crossing without a copy write
  localparam int COPY_END = 2 * WINDOW + 3;  // last copy write cycle
  localparam int RANK_W = 16;

  function automatic logic [8:0] event_len(input logic [1:0] window);
    return 9'd1 + 9'(window) * 9'(RB);
  endfunction

  // Beats sent since reset and the count at which each event ends, both
  // modulo 512, which is more than eight events of three records.
  wire [2:0] watch;
  logic [9:0] age;
  logic covered;
  logic [8:0] sent;
  logic [8:0] tail_end;
  logic [8:0] end_at[0:7];

  wire [8:0] accept_end = tail_end + event_len(u_dut.l1_act_win_q);

  smp_l1_watch_fv u_watch (.watch(watch));

  always @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      sent <= 9'd0;
      tail_end <= 9'd0;
    end else begin
      if (xfer) sent <= sent + 9'd1;
      if (accept) begin
        tail_end <= accept_end;
        end_at[sh_wr[2:0]] <= accept_end;
      end
    end
    if (accept && sh_wr[2:0] == watch) begin
      age <= 10'd2;
      covered <= ro_tready;
    end else begin
      if (age != 10'h3ff) age <= age + 10'd1;
      covered <= covered && ro_tready;
    end
  end

  // Outstanding events run from the oldest slot to the write pointer. The
  // issued ones come first, then the copied ones.
  wire [3:0] outstanding = stored - 4'(last_xfer);
  wire [3:0] oldest = sh_wr - outstanding;
  wire [2:0] youngest = sh_wr[2:0] - 3'd1;
  wire [3:0] issued = rd_ptr - oldest;
  wire [3:0] copied = copy_ptr - oldest;
  wire [8:0] head_unissued = issue_header ? event_len(head_win) :
      event_len(head_win) - 9'(issue_pos);

  logic [2:0] pos[0:7];
  logic [7:0] live;
  logic [8:0] left[0:7];  // beats to send up to the end of the event

  always_comb begin
    for (int s = 0; s < 8; s++) begin
      pos[s] = 3'(s) - oldest[2:0];
      live[s] = {1'b0, pos[s]} < outstanding;
      left[s] = end_at[s] - sent;
    end
  end

  // TRACKING INVARIANTS
  // Every outstanding event ends its window's length after the one before
  // it, without a wrap, and the issued ones lie inside the output queue.
  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      i_track_tail : assert (outstanding == 4'd0 ?
                             (tail_end == sent && held == 3'd0 && !in_event) :
                             (on && end_at[youngest] == tail_end));
    end
  end

  for (slot = 0; slot < 8; slot++) begin : g_track
    wire [1:0] win = u_dut.l1_desc_q[slot][37:36];
    wire [8:0] ahead = end_at[slot] - event_len(win) - sent;
    wire [2:0] pos_here = pos[slot];

    always @(posedge clk_sys) begin
      if (rst_sys_n) begin
        i_live_win : assert (!live[slot] || win != 2'd0);
        i_chain : assert (!live[slot] || (pos_here == 3'd0 ?
                          left[slot] == (in_event ? 9'(event_beats) - 9'(beats) : event_len(win)) :
                          (ahead == left[3'(slot) - 3'd1] && left[slot] > ahead)));
        i_issued : assert (!live[slot] || {1'b0, pos_here} >= issued || left[slot] <= 9'(held));
        i_head_left : assert (!live[slot] || {1'b0, pos_here} != issued ||
                              left[slot] == 9'(held) + head_unissued);
      end
    end
  end

  // RANK
  // FREE times the age of the watched event and the cycles it may still
  // need. Before its copy ends it waits for it. After that every cycle issues
  // a beat of it or of an event ahead, except a copy write cycle and a cycle
  // with a full queue, and its last beat leaves two cycles after its issue.
  // The phase weight spreads the copy write cycles of a crossing over its
  // free cycles, so the rank never rises from one cycle to the next.
  function automatic logic [RANK_W-1:0] phase_weight(input logic [3:0] phase);
    logic [3:0] step;
    step = (phase > 4'(COPY_END)) ? phase - 4'(COPY_END + 1) : phase + 4'(10 - COPY_END);
    if (step <= 4'(FREE)) return RANK_W'(2 * WINDOW) * RANK_W'(step);
    return RANK_W'(2 * WINDOW * FREE + FREE * FREE) - RANK_W'(FREE) * RANK_W'(step);
  endfunction

  wire [1:0] watch_win = u_dut.l1_desc_q[watch][37:36];
  wire [8:0] unissued = (left[watch] > 9'(held)) ? left[watch] - 9'(held) : 9'd0;
  wire is_copied = {1'b0, pos[watch]} < copied;
  wire copying = !is_copied && u_dut.l1_copy_q && copy_ptr[2:0] == watch;
  wire [4:0] copy_done = 5'd2 * 5'(watch_win) + 5'd4;
  wire [4:0] copy_wait = copying ? copy_done - 5'(tim_phase) :
      (tim_phase == 4'd0) ? copy_done : copy_done + 5'd11 - 5'(tim_phase);
  wire [RANK_W-1:0] rank = RANK_W'(FREE) * (RANK_W'(age) + RANK_W'(1) +
                                            (is_copied ? RANK_W'(0) : RANK_W'(copy_wait))) +
      RANK_W'(11) * (RANK_W'(unissued) + RANK_W'(held == 3'd3)) +
      (is_copied ? phase_weight(tim_phase) :
                   RANK_W'(2 * FREE) * RANK_W'(2'(WINDOW) - watch_win));
  wire watched = live[watch] && covered;

  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      // the watched event leaves within the bound
      a_progress : assert (!watched || age <= 10'(BOUND));

      // Once every beat of it is issued, it leaves as the held beats drain.
      i_rank : assert (!watched || (unissued == 9'd0 ?
                       RANK_W'(age) + RANK_W'(left[watch]) - RANK_W'(ent_valid[0]) <=
                       RANK_W'(BOUND) : rank <= RANK_W'(FREE * BOUND)));
    end
  end

endmodule
