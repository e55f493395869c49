`timescale 1ps / 1fs
`include "smp_tb_names.svh"
`include "smp_tb_ring_pkg.svh"
package `SMP_TB_PKG;

  // LIMITS AND TIME
  localparam int MAX_LINKS = 104;
  localparam int MAX_BCID = 4096;
  localparam longint XING_FS = 64'd25_000_000;
  localparam longint WORD_FS = 64'd3_125_000;
  localparam longint HALF_WORD_FS = 64'd1_562_500;
  localparam longint UI_FS = 64'd156_250;
  localparam int UI_PER_WORD = 20;
  localparam int UI_PER_XING = 160;
  localparam longint CYC = 11;

  // LINE WORDS
  localparam logic [15:0] PAD_WORD = 16'hC5BC;
  localparam logic [7:0] K29_7 = 8'hFD;

  // CANDIDATE CONTENT MODES
  localparam int MODE_MIX = 0;
  localparam int MODE_DENSE = 1;
  localparam int MODE_STRADDLE = 2;
  localparam int MODE_ISO = 3;  // few RoIs, so that isolation entries match often
  localparam int MODE_EDGE = 4;  // MODE_ISO on the links marked in lk_edge, few candidates elsewhere

  localparam longint T_SYS_FS = 64'd2_272_727;

  // BUILD
  int num_barrel;
  int num_endcap;
  int nl;
  longint tx_start;  // cycle of the first output word after the strobe

  // SHARED STATE
  longint sys_edge;
  int log_fd;
  int tx_fd;
  int orbit_len = 3564;
  longint seed = 1;
  int cand_mode = MODE_MIX;
  int straddle_barrel[4];
  int straddle_endcap[4];
  int straddle_roi_a = 5;
  int straddle_roi_b = 9;
  int tb_errors;
  string test_name = "none";
  int ring_chip = -1;  // position in the ring testbench, -1 for a chip alone

  // LINK CONTROLS, one entry per link
  int lk_phase[MAX_LINKS];  // UI from the strobe to the sample of word 0
  int lk_phase_next[MAX_LINKS];  // phase after the next PHY reset
  int lk_label[MAX_LINKS];  // BCID = sender crossing - label
  bit lk_hold_reset[MAX_LINKS];
  bit lk_stop[MAX_LINKS];
  bit lk_idle[MAX_LINKS];
  int lk_err_every[MAX_LINKS];
  longint lk_burst_fs[MAX_LINKS];
  int lk_burst_len[MAX_LINKS];
  longint lk_disp_fs[MAX_LINKS];
  longint lk_kmis_fs[MAX_LINKS];
  longint lk_long_fs[MAX_LINKS];
  longint lk_short_fs[MAX_LINKS];
  int lk_slip_req[MAX_LINKS];
  int lk_phy_req[MAX_LINKS];
  longint lk_phy_stop_fs[MAX_LINKS];
  int lk_phy_idle_words[MAX_LINKS];
  int lk_rst_req[MAX_LINKS];
  int lk_rst_edges[MAX_LINKS];
  bit lk_edge[MAX_LINKS];  // edge link of the exchange, dense in MODE_EDGE
  bit lk_force[MAX_LINKS][4];  // slot sends lk_force_word in place of its random candidate
  logic [15:0] lk_force_word[MAX_LINKS][4];

  // PRBS SENDER, one entry per link
  localparam int PRBS_FLIP = 0;  // bits of the word inverted on the line
  localparam int PRBS_K = 1;  // K flag on the byte of each set bit of the mask
  localparam int PRBS_CODE = 2;  // code error flag, byte kept
  localparam int PRBS_DISP = 3;  // disparity error flag, byte kept
  localparam int PRBS_IDLE = 4;  // padding in place of the word, sequence runs on
  bit lk_prbs[MAX_LINKS];  // PRBS words in place of frames
  bit lk_prbs15[MAX_LINKS];  // 0 PRBS-7, 1 PRBS-15
  longint lk_prbs_err_fs[MAX_LINKS];  // first errored word at the first edge from this time
  int lk_prbs_err_kind[MAX_LINKS];
  logic [15:0] lk_prbs_err_mask[MAX_LINKS];  // bits, or bytes in bits 1:0
  int lk_prbs_err_words[MAX_LINKS];  // errored words in the run
  int lk_prbs_err_every[MAX_LINKS];  // words from one errored word to the next, 1 for a burst
  longint lk_prbs_sent[MAX_LINKS];  // words since the sequence started
  int lk_prbs_errored[MAX_LINKS];  // words that left the sender errored

  // LINK BOOKKEEPING
  longint lk_eof_fs[MAX_LINKS][MAX_BCID];  // slot write of the latest frame per BCID
  bit lk_clean[MAX_LINKS][MAX_BCID];
  int lk_cnt_code[MAX_LINKS];  // words with a code or disparity flag
  int lk_cnt_bad[MAX_LINKS];  // frame periods with a missing or misplaced end-of-frame word
  int lk_cnt_fault[MAX_LINKS];  // frame periods with any fault
  bit lk_in_reset[MAX_LINKS];

  // TTC
  bit ttc_enable;
  bit ttc_bcr_enable = 1'b1;
  int ttc_phase;  // the BCR comes in cycle 10 - ttc_phase of the last crossing of an orbit
  int ttc_shift;  // cycles from the common crossing grid to this chip's BCR and strobe
  longint ttc_last_bcr;
  longint ttc_force_bcr;  // extra BCR at this edge
  longint timing_start;  // edge of the BCR that started the timing unit

  // TX MONITOR RESULTS
  int tx_frames;
  bit tx_timing_run;
  longint tx_last_edge;
  logic [127:0] tx_last_map;
  int tx_last_bcid;

  // TIME HELPERS
  function automatic longint now_fs();
    return longint'($realtime * 1000.0);
  endfunction

  function automatic longint sys_edge_fs(longint index);
    return (index * 2 * XING_FS + CYC) / (2 * CYC);
  endfunction

  function automatic int floor_div(int a, int b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic int pos_mod(int a, int b);
    return a - b * floor_div(a, b);
  endfunction

  // RANDOM NUMBERS, splitmix64 so that content depends on the crossing only
  function automatic longint unsigned mix64(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned hash3(longint unsigned a, longint unsigned b,
                                            longint unsigned c);
    return mix64(mix64(mix64(longint'(seed) ^ a) ^ b) ^ c);
  endfunction

  // LOGGING
  // A chip of the ring can run on after its logs are closed, until the other chip ends.
  function automatic void log_line(string text);
    if (log_fd != 0) $fwrite(log_fd, "%s\n", text);
  endfunction

  function automatic void tb_error(string text);
    tb_errors++;
    $display("ERROR: %0d ps %s", longint'($realtime), text);
  endfunction

  function automatic void log_phase(int link);
    log_line($sformatf("phase %0d %0d %0d", now_fs(), link, lk_phase[link]));
  endfunction

  function automatic void log_dc(int link, bit on);
    log_line($sformatf("dc %0d %0d %0d", now_fs(), link, on));
  endfunction

  function automatic void log_check(bit on);
    log_line($sformatf("chk %0d %0d", now_fs(), on));
  endfunction

  function automatic void log_point(string label);
    log_line($sformatf("point %0d %s", now_fs(), label));
  endfunction

  // CRC-8 of the link frame, polynomial 0x07, MSB first
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] c;
    c = crc ^ data;
    for (int i = 0; i < 8; i++) c = c[7] ? ((c << 1) ^ 8'h07) : (c << 1);
    return c;
  endfunction

endpackage
