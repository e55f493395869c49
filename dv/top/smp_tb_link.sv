`timescale 1ps / 1fs
`include "smp_tb_names.svh"
// Testbench bookkeeping in clocked processes uses blocking assignments on purpose.
/* verilator lint_off BLKSEQ */
// Candidate fields and slot numbers are computed in int and used in part.
/* verilator lint_off UNUSEDSIGNAL */
// Word-level model of one sector link and its receiving PHY.
module `SMP_TB_LINK #(
    parameter int LINK   = 0,
    parameter bit ENDCAP = 1'b0
) (
    output logic        lnk_clk,
    output logic        lnk_rst_n,
    output logic [15:0] lnk_data,
    output logic [ 1:0] lnk_charisk,
    output logic [ 1:0] lnk_code_err,
    output logic [ 1:0] lnk_disp_err
);
  import `SMP_TB_PKG::*;

  localparam int NCAND = ENDCAP ? 4 : 2;
  localparam int EOF_POS = NCAND + 1;

  // CLOCK STATE
  longint edge_index;  // grid index of the current rising edge
  longint last_edge = -1;
  int restart_count;
  bit phy_active;
  int phy_release_edges;
  bit rst_active;
  int rst_edges_left;
  int phy_seen;
  int rst_seen;
  longint idle_until = -1;  // PHY sends padding up to this edge after a reset

  // FRAME BEING SENT
  longint frame_bunch = -1;
  logic [15:0] frame_data[8];
  logic [1:0] frame_k[8];
  bit frame_damage[8];
  logic [15:0] frame_words[5];  // candidate words and flags word, as logged
  int frame_bcid;

  // DATA STATE
  int restart_seen;
  int slip_seen;
  bit damaged[8];  // fault per word of the last eight, by stream index
  bit eof_fault[8];  // missing or misplaced end-of-frame word
  int burst_left;
  int err_count;
  longint rng;

  // PRBS STATE
  logic [30:0] prbs_hist;  // bit k is sequence bit n-1-k
  bit prbs_running;
  bit prbs_pattern;
  int prbs_err_left;
  int prbs_err_gap;

  // PENDING SLOT WRITES, two edges after a word is driven
  int pend_left[4];
  bit pend_eof[4];
  longint pend_bunch[4];
  longint info_first_fs[4];
  int info_bcid[4];
  bit info_clean[4];
  string info_words[4];

  // TIME
  task automatic wait_until_fs(longint t_fs);
    longint now;
    now = now_fs();
    /* verilator lint_off ZERODLY */
    if (t_fs > now) #((t_fs - now) / 1000.0);
    /* verilator lint_on ZERODLY */
  endtask

  function automatic longint phase_fs();
    return longint'(pos_mod(lk_phase[LINK], UI_PER_WORD)) * UI_FS;
  endfunction

  function automatic longint next_rand();
    rng = mix64(rng + seed + longint'(LINK) * 64'd7919);
    return rng;
  endfunction

  function automatic void update_reset();
    logic value;
    value = !(lk_hold_reset[LINK] || phy_active || rst_active);
    if (value !== lnk_rst_n) begin
      lnk_rst_n = value;
      lk_in_reset[LINK] = !value;
      log_line($sformatf("lrst %0d %0d %0d", now_fs(), LINK, value));
    end
  endfunction

  // CLOCK AND RESETS
  initial begin
    longint ph;
    longint t;
    longint k;
    lnk_clk = 1'b0;
    lnk_rst_n = 1'b1;
    #100;
    update_reset();
    forever begin
      ph = phase_fs();
      t = now_fs();
      k = (t <= ph) ? 0 : (t - ph + WORD_FS - 1) / WORD_FS;
      if (k <= last_edge) k = last_edge + 1;
      wait_until_fs(k * WORD_FS + ph);

      if (lk_phy_req[LINK] != phy_seen) begin
        phy_seen = lk_phy_req[LINK];
        phy_active = 1'b1;
        update_reset();
        log_line($sformatf("lstop %0d %0d", now_fs(), LINK));
        wait_until_fs(now_fs() + lk_phy_stop_fs[LINK]);
        lk_phase[LINK] = lk_phase_next[LINK];
        log_phase(LINK);
        phy_release_edges = 3;
        restart_count++;
        continue;
      end
      if (lk_stop[LINK]) begin
        log_line($sformatf("lstop %0d %0d", now_fs(), LINK));
        wait (!lk_stop[LINK]);
        restart_count++;
        continue;
      end

      edge_index = k;
      last_edge = k;
      if (phy_active && phy_release_edges > 0) phy_release_edges--;
      if (rst_active && rst_edges_left > 0) rst_edges_left--;
      lnk_clk = 1'b1;
      wait_until_fs(k * WORD_FS + ph + HALF_WORD_FS);
      lnk_clk = 1'b0;

      // resets change between rising edges only
      if (phy_active && phy_release_edges == 0) begin
        phy_active = 1'b0;
        idle_until = k + longint'(lk_phy_idle_words[LINK]);
      end
      if (rst_active && rst_edges_left == 0) rst_active = 1'b0;
      if (lk_rst_req[LINK] != rst_seen) begin
        rst_seen = lk_rst_req[LINK];
        rst_active = 1'b1;
        rst_edges_left = lk_rst_edges[LINK];
      end
      update_reset();
    end
  end

  // CANDIDATE CONTENT
  function automatic logic [15:0] cand_word(longint bunch, int slot);
    longint unsigned h;
    longint unsigned scene;
    int level;
    int pt;
    int roi;
    if (lk_force[LINK][slot]) return lk_force_word[LINK][slot];
    h = hash3(longint'(bunch), longint'(LINK), longint'(slot));
    scene = hash3(longint'(bunch), 64'd1000, 64'd0);
    level = 1 + int'(hash3(longint'(bunch), 64'd1001, 64'd0) % 15);
    roi = ((h >> 16) % 4 == 0) ? int'((h >> 20) % 4) : int'((h >> 24) % 256);
    if (cand_mode == MODE_ISO || (cand_mode == MODE_EDGE && lk_edge[LINK])) begin
      roi = ((h >> 16) % 4 == 0) ? 0 : int'((h >> 20) % 8);
      pt  = (h % 10 < 7) ? 1 + int'((h >> 8) % 15) : 0;
    end else if (cand_mode == MODE_EDGE) begin
      pt = (h % 100 < 4) ? 1 + int'((h >> 8) % 15) : 0;
    end else if (cand_mode == MODE_DENSE) begin
      if (scene % 8 == 0) pt = level;
      else if (scene % 16 == 1) pt = 0;
      else pt = (h % 10 < 9) ? 1 + int'((h >> 8) % 15) : 0;
    end else begin
      case (int'(scene % 16))
        0: pt = 0;
        1: pt = level;
        2: pt = 1 + int'((h >> 8) % 15);
        3: pt = (h % 10 < 7) ? ((level == 15) ? 15 : level + int'((h >> 8) % 2)) : 0;
        4: begin
          pt  = (h % 2 == 1) ? level : 0;
          roi = int'((h >> 20) % 4);
        end
        default: pt = (h % 100 < 25) ? 1 + int'((h >> 8) % 15) : 0;
      endcase
      if (cand_mode == MODE_STRADDLE && slot == 0) begin
        for (int i = 0; i < 4; i++) begin
          if (straddle_barrel[i] == LINK) begin
            pt  = level;
            roi = straddle_roi_a;
          end
          if (straddle_endcap[i] == LINK) begin
            pt  = level;
            roi = straddle_roi_b;
          end
        end
      end
    end
    return {4'(h >> 32), 4'(pt), 8'(roi)};
  endfunction

  task automatic make_frame(longint bunch);
    longint sender;
    logic [7:0] crc;
    string words;
    sender = bunch - longint'(lk_label[LINK]);
    frame_bunch = bunch;
    frame_bcid = pos_mod(int'(sender % longint'(orbit_len)), orbit_len);
    crc = 8'h00;
    words = "";
    for (int w = 0; w < 8; w++) begin
      frame_data[w] = PAD_WORD;
      frame_k[w] = 2'b01;
      frame_damage[w] = 1'b0;
    end
    for (int s = 0; s <= NCAND; s++) begin
      frame_words[s] = (s < NCAND) ? cand_word(sender, s) :
          {4'(hash3(longint'(sender), longint'(LINK), 64'd99)), 12'(frame_bcid)};
      frame_data[s] = frame_words[s];
      frame_k[s] = 2'b00;
      crc = crc8_byte(crc, frame_words[s][7:0]);
      crc = crc8_byte(crc, frame_words[s][15:8]);
      words = {words, $sformatf(" %04h", frame_words[s])};
    end
    frame_data[EOF_POS] = {crc, K29_7};

    // faults placed in this frame
    if (lk_kmis_fs[LINK] != 0 && now_fs() >= lk_kmis_fs[LINK]) begin
      lk_kmis_fs[LINK] = 0;
      frame_data[0][7:0] = K29_7;
      frame_k[0] = 2'b01;
      frame_damage[0] = 1'b1;
    end
    if (lk_long_fs[LINK] != 0 && now_fs() >= lk_long_fs[LINK]) begin
      lk_long_fs[LINK] = 0;
      frame_data[EOF_POS+1] = 16'(next_rand()) & 16'h7F7F;
      frame_k[EOF_POS+1] = 2'b00;
      frame_damage[EOF_POS+1] = 1'b1;
    end
    if (lk_short_fs[LINK] != 0 && now_fs() >= lk_short_fs[LINK]) begin
      lk_short_fs[LINK] = 0;
      frame_data[NCAND] = frame_data[EOF_POS];
      frame_k[NCAND] = 2'b01;
      frame_data[EOF_POS] = PAD_WORD;
      frame_damage[NCAND] = 1'b1;
      frame_damage[EOF_POS] = 1'b1;
    end
    info_words[int'(bunch % 4)] = words;
    info_bcid[int'(bunch % 4)] = frame_bcid;
    info_first_fs[int'(bunch % 4)] = -1;
  endtask

  // PRBS SEQUENCE, bit b[16w + i] of the sequence is bit i of word w
  function automatic logic [15:0] prbs_next();
    logic [15:0] word;
    logic b;
    for (int i = 0; i < 16; i++) begin
      b = prbs_pattern ? (prbs_hist[14] ^ prbs_hist[13]) : (prbs_hist[6] ^ prbs_hist[5]);
      word[i] = b;
      prbs_hist = {prbs_hist[29:0], b};
    end
    return word;
  endfunction

  function automatic void prbs_start();
    prbs_running = 1'b1;
    prbs_pattern = lk_prbs15[LINK];
    prbs_hist = 31'(next_rand()) | 31'h1;
    lk_prbs_sent[LINK] = 0;
    prbs_err_left = 0;
    log_line($sformatf("prbs %0d %0d on %0d %08h", now_fs(), LINK, prbs_pattern ? 15 : 7, prbs_hist));
  endfunction

  function automatic void prbs_stop();
    prbs_running = 1'b0;
    log_line($sformatf("prbs %0d %0d off %0d", now_fs(), LINK, lk_prbs_sent[LINK]));
  endfunction

  // Applies the planned error of this word to the clean word, and records the word if it
  // leaves errored.
  function automatic void prbs_word(inout logic [15:0] data, inout logic [1:0] charisk,
                                    inout logic [1:0] code, inout logic [1:0] disp);
    logic [15:0] clean;
    clean = prbs_next();
    data = clean;
    charisk = 2'b00;
    if (lk_prbs_err_fs[LINK] != 0 && now_fs() >= lk_prbs_err_fs[LINK]) begin
      lk_prbs_err_fs[LINK] = 0;
      prbs_err_left = lk_prbs_err_words[LINK];
      prbs_err_gap = 0;
    end
    if (prbs_err_left > 0 && prbs_err_gap == 0) begin
      prbs_err_left--;
      prbs_err_gap = (lk_prbs_err_every[LINK] > 1) ? lk_prbs_err_every[LINK] - 1 : 0;
      case (lk_prbs_err_kind[LINK])
        PRBS_K: charisk = lk_prbs_err_mask[LINK][1:0];
        PRBS_CODE: code = code | lk_prbs_err_mask[LINK][1:0];
        PRBS_DISP: disp = disp | lk_prbs_err_mask[LINK][1:0];
        PRBS_IDLE: begin
          data = PAD_WORD;
          charisk = 2'b01;
        end
        default: data = data ^ lk_prbs_err_mask[LINK];
      endcase
    end else if (prbs_err_gap > 0) prbs_err_gap--;
    for (int b = 0; b < 2; b++) begin
      if (code[b] && lk_prbs_err_kind[LINK] != PRBS_CODE) begin
        data[8*b+:8] = 8'(next_rand()) & 8'h7F;
        charisk[b] = 1'b0;
      end
    end
    if (data != clean || charisk != 0 || code != 0 || disp != 0) begin
      lk_prbs_errored[LINK]++;
      log_line($sformatf("prbsw %0d %0d %0d %04h %1h %1h %1h", now_fs(), LINK, lk_prbs_sent[LINK],
                         data, charisk, code, disp));
    end
    lk_prbs_sent[LINK]++;
  endfunction

  // WORDS, driven after each rising edge
  always @(posedge lnk_clk) begin
    longint m;
    longint bunch;
    int w;
    int slot;
    logic [15:0] data;
    logic [1:0] charisk;
    logic [1:0] code;
    logic [1:0] disp;
    bit damage;
    bit idle;
    bit clean;
    bit eof_bad;

    if (restart_seen != restart_count) begin
      restart_seen = restart_count;
      for (int i = 0; i < 4; i++) pend_left[i] = 0;
      for (int i = 0; i < 8; i++) begin
        damaged[i]   = 1'b1;
        eof_fault[i] = 1'b1;
      end
      burst_left = 0;
      if (prbs_running) prbs_stop();
    end
    if (lk_slip_req[LINK] != slip_seen) begin
      lk_phase[LINK] += UI_PER_WORD * (lk_slip_req[LINK] - slip_seen);
      slip_seen = lk_slip_req[LINK];
      log_phase(LINK);
    end

    // slot writes of words driven two edges ago
    for (int i = 0; i < 4; i++) begin
      if (pend_left[i] > 0) begin
        pend_left[i]--;
        if (pend_left[i] == 0) begin
          slot = int'(pend_bunch[i] % 4);
          if (!pend_eof[i]) info_first_fs[slot] = now_fs();
          else if (!lk_in_reset[LINK]) begin
            log_line($sformatf("frm %0d %0d %0d %0d %0d %0d%s", now_fs(), LINK, pend_bunch[i],
                               info_bcid[slot], info_first_fs[slot], info_clean[slot],
                               info_words[slot]));
            lk_eof_fs[LINK][info_bcid[slot]] = now_fs();
            lk_clean[LINK][info_bcid[slot]] = info_clean[slot];
          end
        end
      end
    end

    // a pattern change restarts the sequence
    if (prbs_running && (!lk_prbs[LINK] || lk_prbs15[LINK] != prbs_pattern)) prbs_stop();
    if (!prbs_running && lk_prbs[LINK]) prbs_start();

    m = edge_index - longint'(floor_div(lk_phase[LINK], UI_PER_WORD)) + 1;
    idle = lk_idle[LINK] || edge_index <= idle_until || m < 0 || prbs_running;
    bunch = (m < 0) ? -1 : m / 8;
    w = int'((m < 0) ? 0 : m % 8);
    if (idle) begin
      data = PAD_WORD;
      charisk = 2'b01;
      damage = 1'b1;
    end else begin
      if (bunch != frame_bunch) make_frame(bunch);
      data = frame_data[w];
      charisk = frame_k[w];
      damage = frame_damage[w];
    end

    // code and disparity errors
    code = 2'b00;
    disp = 2'b00;
    if (lk_burst_fs[LINK] != 0 && now_fs() >= lk_burst_fs[LINK]) begin
      lk_burst_fs[LINK] = 0;
      burst_left = lk_burst_len[LINK];
    end
    if (burst_left > 0) begin
      burst_left--;
      code = 2'b11;
    end
    if (lk_err_every[LINK] > 0) begin
      err_count++;
      if (err_count >= lk_err_every[LINK]) begin
        err_count = 0;
        code = code | ((next_rand() % 2 == 0) ? 2'b01 : 2'b10);
      end
    end
    if (lk_disp_fs[LINK] != 0 && now_fs() >= lk_disp_fs[LINK]) begin
      lk_disp_fs[LINK] = 0;
      disp = (next_rand() % 2 == 0) ? 2'b01 : 2'b10;
    end
    if (prbs_running) prbs_word(data, charisk, code, disp);
    else begin
      for (int b = 0; b < 2; b++) begin
        if (code[b]) begin
          data[8*b+:8] = 8'(next_rand()) & 8'h7F;
          charisk[b] = 1'b0;
        end
      end
    end
    if (code != 0 || disp != 0) begin
      lk_cnt_code[LINK]++;
      damage = 1'b1;
    end

    // frame period bookkeeping
    if (idle) eof_bad = 1'b1;
    else if (w == EOF_POS) eof_bad = !(data[7:0] == K29_7 && charisk[0]);
    else eof_bad = data[7:0] == K29_7 && charisk[0];
    damaged[pos_mod(int'(m % 8), 8)] = damage;
    eof_fault[pos_mod(int'(m % 8), 8)] = eof_bad;
    if (!idle && w == EOF_POS) begin
      clean = 1'b1;
      eof_bad = 1'b0;
      for (int i = 0; i < 8; i++) begin
        if (damaged[i]) clean = 1'b0;
        if (eof_fault[i]) eof_bad = 1'b1;
      end
      if (eof_bad) lk_cnt_bad[LINK]++;
      if (!clean) lk_cnt_fault[LINK]++;
      info_clean[int'(bunch % 4)] = clean;
    end
    if (!idle && (w == 0 || w == EOF_POS)) begin
      for (int i = 0; i < 4; i++) begin
        if (pend_left[i] == 0) begin
          pend_left[i] = 2;
          pend_eof[i] = w == EOF_POS;
          pend_bunch[i] = bunch;
          break;
        end
      end
    end

    lnk_data <= data;
    lnk_charisk <= charisk;
    lnk_code_err <= code;
    lnk_disp_err <= disp;
  end

endmodule
