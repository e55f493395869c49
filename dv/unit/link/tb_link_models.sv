// Link PHY and timing unit models shared by the link path testbenches.
`timescale 1ps / 1fs
// Times are 64-bit and mix freely with narrower fields, and the models use
// blocking assignments in their clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
// Waits are computed from femtosecond times.
/* verilator lint_off ZERODLY */
/* verilator lint_off PROCASSINIT */
// The testbench reads model state through hierarchical references.
/* verilator lint_off UNUSEDSIGNAL */

// Times are integer femtoseconds throughout, so that link and system edges
// compare exactly.
package tb_link_pkg;

  localparam longint XING_FS = 64'd25_000_000;  // bunch crossing
  localparam longint WORD_FS = 64'd3_125_000;  // link word period
  localparam longint TSYS_NUM = XING_FS;  // system period is TSYS_NUM / 11
  localparam longint PULSE_DELAY_FS = 64'd20_000;  // clock to output of the model registers
  localparam longint DATA_DELAY_FS = 64'd100_000;  // PHY output delay after a link edge

  typedef enum int {
    FAULT_NONE,
    FAULT_CODE,       // code error flag on candidate 0
    FAULT_NO_EOF,     // end-of-frame word replaced by padding
    FAULT_MISPLACED,  // candidate 0 low byte turned into K29.7
    FAULT_K_DATA,     // K flag on the high byte of candidate 0
    FAULT_BAD_PAD,    // last padding word before the frame is not padding
    FAULT_BAD_CRC,    // CRC byte inverted
    FAULT_SHIFT       // frame sent two words late, end of frame misplaced
  } fault_e;

  function automatic longint now_fs();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  // Independent bit-serial CRC-8, polynomial 0x07, MSB first.
  function automatic logic [7:0] crc8_bytes(input logic [7:0] bytes[], input int count);
    logic [7:0] crc = 8'h00;
    for (int b = 0; b < count; b++) begin
      for (int i = 7; i >= 0; i--) begin
        logic fb = crc[7] ^ bytes[b][i];
        crc = {crc[6:0], 1'b0};
        if (fb) crc ^= 8'h07;
      end
    end
    return crc;
  endfunction

  // System edge m is at m * 25 ns / 11, rounded to the femtosecond.
  function automatic longint sys_edge_fs(longint m);
    return (m * TSYS_NUM + 5) / 11;
  endfunction

endpackage

module tb_link_tx #(
    parameter int LINK_TYPE = 0
) (
    output logic lnk_clk,
    output logic [15:0] lnk_data,
    output logic [1:0] lnk_charisk,
    output logic [1:0] lnk_code_err,
    output logic [1:0] lnk_disp_err
);
  import tb_link_pkg::*;

  localparam int NC = (LINK_TYPE != 0) ? 4 : 2;
  localparam int EOF_WORD = NC + 1;
  localparam logic [7:0] K28_5 = 8'hBC;
  localparam logic [7:0] D5_6 = 8'hC5;

  // CONTROLS
  longint phase = 64'd30_000_000;  // edge k is at phase + k * WORD_FS
  bit stopped = 1'b0;
  bit idle = 1'b0;
  int orbit = 3564;
  fault_e fault[longint];  // by frame number
  longint burst_from = -1;  // words sampled in [burst_from, burst_to] are garbage
  longint burst_to = -1;
  longint last_edge = -1;
  int unsigned burst_seed = 32'd7;

  // PRBS SENDER
  // With prbs_len 7 or 15 the link sends that sequence instead of frames,
  // bit b[16*k + i] as bit i of the word at edge k. Idle and bursts still
  // apply on top. The words sampled at each edge are recorded while record
  // is set, for the reference checker of the testbench.
  int prbs_len = 0;
  bit prbs_zero = 1'b0;  // all-zero words instead of the sequence
  logic [15:0] prbs_flip[longint];  // bits inverted, by edge
  logic [1:0] prbs_k[longint];  // K flags, by edge
  logic [1:0] prbs_code[longint];  // code error flags, by edge
  bit prbs_seq7[] = new[127];
  bit prbs_seq15[] = new[32767];
  bit record = 1'b0;
  logic [15:0] rec_data[longint];
  logic [1:0] rec_charisk[longint];
  logic [1:0] rec_code[longint];

  // FRAME CONTENT
  function automatic logic [15:0] cand_word(longint f, int s);
    logic [7:0] roi;
    logic [3:0] pt;
    logic [3:0] flags;
    case (s)
      0: roi = f[7:0];
      1: roi = f[15:8];
      2: roi = f[7:0] ^ 8'hA5;
      default: roi = f[15:8] ^ 8'h3C;
    endcase
    pt = 4'(1 + ((f + 3 * s) % 15));
    flags = 4'((f >> s) & 15);
    return {flags, pt, roi};
  endfunction

  function automatic logic [15:0] flags_word(longint f);
    logic [11:0] bcid = 12'(f % orbit);
    return {f[3:0] ^ 4'h9, bcid};
  endfunction

  function automatic logic [7:0] frame_crc(longint f);
    logic [7:0] bytes[] = new[2 * (NC + 1)];
    for (int s = 0; s < NC; s++) begin
      logic [15:0] w = cand_word(f, s);
      bytes[2*s]   = w[7:0];
      bytes[2*s+1] = w[15:8];
    end
    bytes[2*NC]   = flags_word(f) & 16'hFF;
    bytes[2*NC+1] = flags_word(f) >> 8;
    return crc8_bytes(bytes, 2 * (NC + 1));
  endfunction

  function automatic longint frame_of(longint f16_low, longint near);
    // Frame number whose low 16 bits are f16_low, closest to near.
    longint base = near - (near & 16'hFFFF) + f16_low;
    if (base > near + 32768) base -= 65536;
    if (base < near - 32768) base += 65536;
    return base;
  endfunction

  function automatic logic [15:0] prbs_word(int len, longint k);
    logic [15:0] word;
    for (int i = 0; i < 16; i++) begin
      if (len == 15) word[i] = prbs_seq15[(16*k+i)%32767];
      else word[i] = prbs_seq7[(16*k+i)%127];
    end
    return word;
  endfunction

  // EDGES
  function automatic longint edge_time(longint k);
    return phase + k * WORD_FS;
  endfunction

  function automatic longint first_edge_after(longint t);
    longint k;
    if (t < phase) return 0;
    k = (t - phase) / WORD_FS + 1;
    return k;
  endfunction

  // Sample time of word w of frame f, and the edge that writes it into a slot.
  function automatic longint sample_time(longint f, int w);
    return edge_time(8 * f + w);
  endfunction

  function automatic longint eof_write_time(longint f);
    return edge_time(8 * f + EOF_WORD + 1);
  endfunction

  function automatic longint first_write_time(longint f);
    return edge_time(8 * f + 1);
  endfunction

  // True when the end-of-frame word of frame f arrives intact at its place.
  function automatic bit eof_intact(longint f);
    longint t = sample_time(f, EOF_WORD);
    if (idle) return 1'b0;
    if (fault.exists(f) && (fault[f] == FAULT_NO_EOF || fault[f] == FAULT_SHIFT)) return 1'b0;
    if (t >= burst_from && t <= burst_to) return 1'b0;
    return 1'b1;
  endfunction

  // WORDS
  task automatic word_at(longint k, output logic [15:0] data, output logic [1:0] charisk,
                         output logic [1:0] code);
    longint f = k / 8;
    int w = int'(k % 8);
    longint t = edge_time(k);
    fault_e ft = fault.exists(f) ? fault[f] : FAULT_NONE;
    fault_e fn = fault.exists(f + 1) ? fault[f+1] : FAULT_NONE;
    data = {D5_6, K28_5};
    charisk = 2'b01;
    code = 2'b00;
    if (!idle) begin
      if (ft == FAULT_SHIFT) begin
        // The whole frame moves two words later.
        if (w >= 2 && w - 2 < NC) begin
          data = cand_word(f, w - 2);
          charisk = 2'b00;
        end else if (w - 2 == NC) begin
          data = flags_word(f);
          charisk = 2'b00;
        end else if (w - 2 == EOF_WORD) begin
          data = {frame_crc(f), 8'hFD};
        end
      end else if (w < NC) begin
        data = cand_word(f, w);
        charisk = 2'b00;
        if (w == 0 && ft == FAULT_CODE) code = 2'b01;
        if (w == 0 && ft == FAULT_MISPLACED) begin
          data = {data[15:8], 8'hFD};
          charisk = 2'b01;
        end
        if (w == 0 && ft == FAULT_K_DATA) charisk = 2'b10;
      end else if (w == NC) begin
        data = flags_word(f);
        charisk = 2'b00;
      end else if (w == EOF_WORD) begin
        data = {frame_crc(f) ^ ((ft == FAULT_BAD_CRC) ? 8'hFF : 8'h00), 8'hFD};
        if (ft == FAULT_NO_EOF) data = {D5_6, K28_5};
      end else if (w == 7 && fn == FAULT_BAD_PAD) begin
        data = 16'h1234;
        charisk = 2'b00;
      end
    end
    if (!idle && prbs_len != 0) begin
      data = prbs_zero ? 16'h0000 : prbs_word(prbs_len, k);
      charisk = 2'b00;
      code = 2'b00;
      if (prbs_flip.exists(k)) data = data ^ prbs_flip[k];
      if (prbs_k.exists(k)) charisk = prbs_k[k];
      if (prbs_code.exists(k)) code = prbs_code[k];
    end
    if (t >= burst_from && t <= burst_to) begin
      data = 16'($urandom(burst_seed));
      burst_seed = burst_seed * 1103515245 + 12345;
      charisk = 2'(data[3:2]);
      code = 2'b11;
    end
  endtask

  task automatic wait_until(longint t);
    longint n = now_fs();
    if (t > n) #((t - n) / 1000.0);
  endtask

  task automatic drive(longint k);
    logic [15:0] data;
    logic [ 1:0] charisk;
    logic [ 1:0] code;
    word_at(k, data, charisk, code);
    lnk_data = data;
    lnk_charisk = charisk;
    lnk_code_err = code;
    lnk_disp_err = 2'b00;
  endtask

  // Sequences from an all-ones start, one bit at a time.
  initial begin
    for (int n = 0; n < 127; n++) prbs_seq7[n] = (n < 7) ? 1'b1 : prbs_seq7[n-7] ^ prbs_seq7[n-6];
    for (int n = 0; n < 32767; n++)
    prbs_seq15[n] = (n < 15) ? 1'b1 : prbs_seq15[n-15] ^ prbs_seq15[n-14];
  end

  // CLOCK AND DATA
  initial begin
    longint k;
    lnk_clk = 1'b0;
    lnk_data = 16'h0000;
    lnk_charisk = 2'b00;
    lnk_code_err = 2'b00;
    lnk_disp_err = 2'b00;
    forever begin
      if (stopped) wait (!stopped);
      k = first_edge_after(now_fs());
      drive(k);
      wait_until(edge_time(k));
      if (!stopped) begin
        if (record) begin
          rec_data[k] = lnk_data;
          rec_charisk[k] = lnk_charisk;
          rec_code[k] = lnk_code_err | lnk_disp_err;
        end
        lnk_clk   = 1'b1;
        last_edge = now_fs();
        wait_until(edge_time(k) + DATA_DELAY_FS);
        drive(k + 1);
        wait_until(edge_time(k) + WORD_FS / 2);
        lnk_clk = 1'b0;
      end
    end
  end

endmodule

module tb_timing #(
    parameter int NLINK = 1
) (
    input logic rst_sys_n,
    input logic [NLINK-1:0] align_req,
    output logic clk_sys,
    output logic tim_run,
    output logic [3:0] tim_phase,
    output logic tim_strobe,
    output logic tim_last,
    output logic [11:0] tim_bc,
    output logic tim_bcr_xing,
    output logic tim_tick,
    output logic tim_status_valid,
    output logic [NLINK-1:0] tim_align_pulse,
    output logic [NLINK-1:0] tim_align_start,
    output logic [NLINK-1:0] tim_align_pend
);
  import tb_link_pkg::*;

  // STATE
  longint edge_index = 0;
  bit start_req = 1'b0;
  bit run = 1'b0;
  int phase = 0;
  longint xing = 0;  // crossing number since the start
  longint first_strobe = 0;  // time of the strobe edge of crossing 0
  longint first_edge = 0;  // system edge index of that strobe
  int orbit = 3564;
  bit bcr_req = 1'b0;
  bit bcr_now = 1'b0;
  bit pending[NLINK];
  bit pulse[NLINK];
  int age[NLINK];
  longint issue_xing[NLINK];
  int issues[NLINK];
  logic [NLINK-1:0] pulse_q;
  logic [NLINK-1:0] start_q;
  logic [NLINK-1:0] pend_q;

  function automatic longint strobe_time(longint x);
    return first_strobe + x * XING_FS;
  endfunction

  // Edge ending cycle c (0..10) of crossing x.
  function automatic longint cycle_end(longint x, int c);
    return sys_edge_fs(first_edge + 11 * x + c + 1);
  endfunction

  task automatic wait_until(longint t);
    longint n = now_fs();
    if (t > n) #((t - n) / 1000.0);
  endtask

  // The link status is a real sample from the second edge after the release.
  int settle_edges = 0;
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) settle_edges <= 0;
    else if (settle_edges < 2) settle_edges <= settle_edges + 1;
  end
  assign tim_status_valid = settle_edges >= 2;

  // Edge 0 is at time zero, so every eleventh edge is on the 25 ns grid.
  initial begin
    clk_sys = 1'b0;
    forever begin
      wait_until(sys_edge_fs(edge_index + 1) - 64'd1_136_000);
      clk_sys = 1'b0;
      wait_until(sys_edge_fs(edge_index + 1));
      edge_index++;
      clk_sys = 1'b1;
    end
  end

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      run = 1'b0;
      phase = 0;
      xing = 0;
      bcr_now = 1'b0;
      for (int l = 0; l < NLINK; l++) begin
        pending[l] = 1'b0;
        pulse[l] = 1'b0;
        age[l] = 99;
      end
    end else begin
      bit strobe_edge;
      bit issue[NLINK];
      for (int l = 0; l < NLINK; l++) begin
        issue[l]   = run && phase == 10 && pending[l];
        pending[l] = align_req[l] || (pending[l] && !issue[l]);
      end
      strobe_edge = 1'b0;
      if (!run) begin
        if (start_req && (edge_index % 11 == 0)) begin
          run = 1'b1;
          start_req = 1'b0;
          phase = 0;
          xing = 0;
          first_edge = edge_index;
          first_strobe = now_fs();
          strobe_edge = 1'b1;
          bcr_now = 1'b1;
        end
      end else if (phase == 10) begin
        phase = 0;
        xing++;
        strobe_edge = 1'b1;
        bcr_now = bcr_req;
        bcr_req = 1'b0;
      end else begin
        phase++;
      end
      for (int l = 0; l < NLINK; l++) begin
        if (issue[l]) begin
          pulse[l] = 1'b1;
          age[l] = 0;
          issue_xing[l] = xing;
          issues[l]++;
        end else if (strobe_edge && age[l] < 99) begin
          age[l]++;
        end
        if (phase == 4) pulse[l] = 1'b0;
      end
    end
    tim_run <= #(PULSE_DELAY_FS / 1000) run;
    tim_phase <= #(PULSE_DELAY_FS / 1000) 4'(phase);
    tim_strobe <= #(PULSE_DELAY_FS / 1000) run && phase == 0;
    tim_last <= #(PULSE_DELAY_FS / 1000) run && phase == 10;
    tim_bc <= #(PULSE_DELAY_FS / 1000) 12'(xing % orbit);
    tim_bcr_xing <= #(PULSE_DELAY_FS / 1000) run && bcr_now;
    tim_tick <= #(PULSE_DELAY_FS / 1000) run && phase == 0 && (xing % 2 == 1);
    for (int l = 0; l < NLINK; l++) begin
      pulse_q[l] = pulse[l];
      start_q[l] = run && phase == 10 && pending[l];
      pend_q[l]  = pending[l];
    end
    tim_align_pulse <= #(PULSE_DELAY_FS / 1000) pulse_q;
    tim_align_start <= #(PULSE_DELAY_FS / 1000) start_q;
    tim_align_pend  <= #(PULSE_DELAY_FS / 1000) pend_q;
  end

endmodule

// Mode changes of a receiver, bound into smp_link_rx. A change is taken at
// the edge after the mode register moved, with the PRBS lock from before the
// change began, and with whether frame lock was seen since the last exit.
// It samples the reset as data.
/* verilator lint_off SYNCASYNCNET */
module tb_prbs_mode_mon (
    input logic lnk_clk,
    input logic rst_n,
    input logic lrx_mode_change,
    input logic lrx_prbs_r,
    input logic lrx_prbs_lock,
    input logic lrx_locked
);
  int exits = 0;
  int entries = 0;
  logic prbs_d = 1'b0;
  logic lock_before = 1'b0;  // PRBS lock before the current change began
  logic exit_locked = 1'b0;  // PRBS lock before the last exit
  logic frame_lock_seen = 1'b0;  // frame lock since the last exit
  logic entry_unlocked = 1'b0;  // last entry came before frame lock returned

  always @(posedge lnk_clk) begin
    prbs_d <= lrx_prbs_r;
    if (!lrx_mode_change) lock_before <= lrx_prbs_lock;
    if (rst_n && lrx_prbs_r != prbs_d) begin
      if (prbs_d) begin
        exits <= exits + 1;
        exit_locked <= lock_before;
        frame_lock_seen <= 1'b0;
      end else begin
        entries <= entries + 1;
        entry_unlocked <= !frame_lock_seen;
      end
    end else if (lrx_locked) begin
      frame_lock_seen <= 1'b1;
    end
  end
endmodule
/* verilator lint_on SYNCASYNCNET */
