`timescale 1ps / 1fs
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_smp_l1 #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int SEED = 1
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  localparam int NL = SMP_NL;
  localparam int REC_W = SMP_REC_W;
  localparam int IDX_W = SMP_IDX_W;
  localparam int SLICE_START = (NUM_BARREL == 32) ? 1 : 2;  // cycle of the slice 0 keys
  localparam int SORT_FIRST = SMP_TX_START - 1;  // first cycle of the sorter result
  localparam int MULT_FIRST = SLICE_START + 5;  // multiplicities hold for one crossing from here
  localparam int USED_FIRST = 2;  // used links hold from cycle 2 to 12
  localparam int XCH_FIRST = 4;  // exchange-used bits hold from cycle 4 to 14
  localparam int PLAY_FIRST = 4;  // the playback bit holds from cycle 4 to 10
  localparam int XING = 11;
  localparam int RB = (NL > 64) ? 11 : 10;
  localparam int FILL_XINGS = 130;
  localparam int MAX_CYCLES = 1500000;
  localparam string NAME = (NUM_BARREL == 32) ? "l1 large" : "l1 small";

  // RECORD LAYOUT
  // The memory word, the pairs of word 0 and the word that holds the
  // used-link map are those that the specification gives for each build.
  localparam bit LARGE = NL > 64;
  localparam int PAIR_W = 2 * REC_W;
  localparam int INFO_W = SMP_BCID_W + SMP_MULT_VEC_W;
  localparam int PM_W = LARGE ? 512 : 256;
  localparam int PAIRS0 = LARGE ? 8 : 3;
  localparam int USED_WORD = LARGE ? 1 : 0;  // record word of the used-link map
  localparam int USED_LSB = (USED_WORD == 0) ? PAIR_W * PAIRS0 + INFO_W : PAIR_W * (8 - PAIRS0);
  localparam int XCH_LSB = PAIR_W * PAIRS0 + INFO_W + ((USED_WORD == 0) ? NL : 0);
  localparam int PLAY_BIT = XCH_LSB + 2;  // ends word 0
  localparam int WORD0_W = LARGE ? 476 : 228;  // data bits of each word
  localparam int WORD1_W = LARGE ? 104 : 240;
  localparam int COLS = PM_W / 256;
  localparam int DATA_W = 247;  // data bits of every codeword
  localparam int CODEWORDS = COLS + 1;
  localparam int WORD1_BEAT = LARGE ? 9 : 3;  // first beat taken from word 1

  // REGISTER WORDS
  localparam logic [9:0] REG_CFG = 10'd0;
  localparam logic [9:0] REG_STATUS = 10'd1;
  localparam logic [9:0] REG_EVCNT = 10'd2;
  localparam logic [9:0] REG_OVF = 10'd3;
  localparam logic [9:0] REG_STICKY = 10'd4;
  localparam logic [9:0] REG_ECC_CNT = 10'd5;
  localparam logic [9:0] REG_PAR_CNT = 10'd6;
  localparam logic [9:0] REG_ECC_ADDR = 10'd7;
  localparam logic [9:0] REG_INJ = 10'd8;
  localparam logic [9:0] REG_CMD = 10'd9;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic tim_run = 1'b0;
  logic tim_strobe = 1'b0;
  logic tim_last = 1'b0;
  logic [3:0] tim_phase = '0;
  logic [11:0] tim_bc = '0;
  logic tim_l1a = 1'b0;
  logic tim_ecr = 1'b0;
  logic [11:0] cfg_orbit_len = 12'd3564;
  logic [11:0] cfg_trig_age = '0;
  logic [16*REC_W-1:0] srt_top_rec_q = '0;
  logic [44:0] mlt_count_q = '0;
  logic [NL-1:0] dec_used_q = '0;
  logic [1:0] xch_used = '0;
  logic spy_playback = 1'b0;
  logic [9:0] rbus_addr = '0;
  logic [31:0] rbus_wdata = '0;
  logic [31:0] rbus_wmask = '0;
  logic rbus_l1_wr = 1'b0;
  wire [31:0] rbus_l1_rdata;
  wire rbus_l1_refuse;
  wire [3:0] l1_irq;
  wire [63:0] ro_tdata;
  wire ro_tvalid;
  logic ro_tready = 1'b0;
  wire ro_tlast;
  wire busy;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_l1 #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys       (clk),
      .rst_sys_n     (rst_n),
      .tim_run       (tim_run),
      .tim_strobe    (tim_strobe),
      .tim_last      (tim_last),
      .tim_phase     (tim_phase),
      .tim_bc        (tim_bc),
      .tim_l1a       (tim_l1a),
      .tim_ecr       (tim_ecr),
      .cfg_orbit_len (cfg_orbit_len),
      .cfg_trig_age  (cfg_trig_age),
      .srt_top_rec_q (srt_top_rec_q),
      .mlt_count_q   (mlt_count_q),
      .dec_used_q    (dec_used_q),
      .xch_used      (xch_used),
      .spy_playback  (spy_playback),
      .rbus_addr     (rbus_addr),
      .rbus_wdata    (rbus_wdata),
      .rbus_wmask    (rbus_wmask),
      .rbus_l1_wr    (rbus_l1_wr),
      .rbus_l1_rdata (rbus_l1_rdata),
      .rbus_l1_refuse(rbus_l1_refuse),
      .l1_irq        (l1_irq),
      .ro_tdata      (ro_tdata),
      .ro_tvalid     (ro_tvalid),
      .ro_tready     (ro_tready),
      .ro_tlast      (ro_tlast),
      .busy          (busy)
  );

  bind smp_l1 smp_l1_chk #(.NUM_LINKS(NUM_BARREL + NUM_ENDCAP)) u_l1_chk (.*);

  // FAILURE
  int errors = 0;

  function automatic void error(input string what);
    errors++;
    if (errors <= 20) $display("%s: cycle %0d: %s", NAME, cycle, what);
  endfunction

  // Injection tallies
  int inj_single = 0;
  int inj_double = 0;
  int inj_parity = 0;
  int par_held = 0;  // parity beats that ro_tready held
  int upsets_read = 0;
  int upsets_unread = 0;
  int ecc_events = 0;
  int par_events = 0;
  int inj_refusals = 0;
  int timed_cases = 0;
  int inj_waited = 0;  // copies of unwritten records only that left a flip pending
  int play_headers[2] = '{default: 0};  // expected headers with each PLAYBACK value

  task automatic finish();
    for (int w = 1; w <= 3; w++) begin
      $display("%s: rate W=%0d, %0d events, %0d beats in %0d cycles with ro_tready high and a copied beat waiting (%0.4f per cycle), %0d cycles in copy shadows, %0.4f per cycle outside them",
               NAME, w, rate_events[w], rate_beats[w], rate_cycles[w],
               real'(rate_beats[w]) / rate_cycles[w], rate_excused[w],
               real'(rate_beats[w]) / (rate_cycles[w] - rate_excused[w]));
      if (rate_events[w] < 100) error($sformatf("only %0d events measured at W=%0d",
                                                rate_events[w], w));
    end
    $display("%s: injected %0d single flips, %0d double flips, %0d parity flips (%0d read while held), %0d upsets read, %0d upsets never read, %0d refused L1_INJ writes, %0d placed cases, %0d copies of unwritten records passing a pending flip on",
             NAME, inj_single, inj_double, inj_parity, par_held, upsets_read, upsets_unread,
             inj_refusals, timed_cases, inj_waited);
    $display("%s: %0d codeword errors and %0d parity errors counted, saturation reached after %0d corrected and %0d uncorrectable",
             NAME, ecc_events, par_events, raw_corr, raw_unc);
    if (inj_single != 256 * CODEWORDS) error($sformatf("%0d single flips injected", inj_single));
    if (par_held == 0) error("no parity error was read while ro_tready held its beat");
    $display("%s: %0d headers with PLAYBACK clear, %0d with it set", NAME, play_headers[0],
             play_headers[1]);
    foreach (play_headers[v]) begin
      if (play_headers[v] == 0) error($sformatf("no header with PLAYBACK %0d", v));
    end
    if (errors == 0) begin
      $display("%s: %0d events, %0d refused, %0d beats checked, %0d register reads in traffic",
               NAME, events_out, refused_total, beats_out, live_reads);
      $display("PASS: %s", NAME);
      $finish;
    end else begin
      $display("FAIL: %s %0d errors", NAME, errors);
      $fatal(1);
    end
  endtask

  // SYNTHETIC RECORDS
  // Every field of crossing n is a hash of n, so any crossing can be
  // recomputed when its record is expected.
  function automatic logic [31:0] mix(input int unsigned a, input int unsigned b);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA77 ^ SEED;
    x ^= x >> 15;
    x *= 32'h2C1B_3C6D;
    x ^= x >> 12;
    x *= 32'h297A_2D39;
    x ^= x >> 15;
    return x;
  endfunction

  function automatic logic [REC_W-1:0] cand_rec(input int n, input int pos);
    logic [31:0] h = mix(n, pos);
    logic [31:0] iso_hash = mix(n, 400 + pos);
    logic [REC_W-1:0] rec = '0;
    logic [IDX_W-1:0] index = IDX_W'(h[31:16] % SMP_NCAND);
    if (h[7:4] == 4'd0 || pos > int'(h[3:0]) + 8) return '0;  // empty position
    rec[SMP_REC_ROI_LSB+:8] = h[15:8];
    rec[SMP_REC_FLAGS_LSB+:4] = h[19:16];
    rec[SMP_REC_NOT_ISO] = iso_hash[0];
    rec[SMP_REC_IDXN_LSB+:IDX_W] = ~index;
    rec[SMP_REC_PT_LSB+:4] = h[7:4];
    return rec;
  endfunction

  function automatic logic [44:0] mult_of(input int n);
    return {mix(n, 100)[12:0], mix(n, 101)};
  endfunction

  // {upper, lower}
  function automatic logic [1:0] xch_of(input int n);
    return mix(n, 300)[1:0];
  endfunction

  function automatic logic play_of(input int n);
    return mix(n, 301)[0];
  endfunction

  function automatic logic [NL-1:0] used_of(input int n);
    logic [127:0] v = {mix(n, 200), mix(n, 201), mix(n, 202), mix(n, 203)};
    return v[NL-1:0];
  endfunction

  function automatic logic [31:0] cand_field(input logic [REC_W-1:0] rec);
    logic [31:0] f = '0;
    if (rec[SMP_REC_PT_LSB+:4] == 4'd0) return '0;
    f[7:0] = rec[SMP_REC_ROI_LSB+:8];
    f[11:8] = rec[SMP_REC_PT_LSB+:4];
    f[15:12] = rec[SMP_REC_FLAGS_LSB+:4];
    f[16+:IDX_W] = ~rec[SMP_REC_IDXN_LSB+:IDX_W];
    f[25] = rec[SMP_REC_NOT_ISO];
    return f;
  endfunction

  // CROSSING COUNT AND BUNCH COUNTER
  int cycle = 0;
  int run_cycle = -1;  // cycles since the first strobe, -1 before it
  int bc_load = 0;
  int orbit = 3564;
  int trig_age = 0;

  function automatic int bc_of(input int n);
    return (bc_load + n) % orbit;
  endfunction

  function automatic logic [11:0] frame_bcid(input int n);
    return 12'((bc_of(n) - trig_age + orbit) % orbit);
  endfunction

  function automatic logic [63:0] record_beat(input int n, input int beat);
    logic [127:0] used;
    if (n < 0) return '0;
    used = 128'(used_of(n));
    if (beat < 8) return {cand_field(cand_rec(n, 2 * beat + 1)), cand_field(cand_rec(n, 2 * beat))};
    if (beat == 8) return {frame_bcid(n), 4'd0, play_of(n), xch_of(n), mult_of(n)};
    if (beat == 9) return used[63:0];
    return used[127:64];
  endfunction

  // Trigger-path results of the crossing whose hold window covers this cycle
  function automatic int source_xing(input int first);
    if (run_cycle < first) return -1000;
    return (run_cycle - first) / XING;
  endfunction

  task automatic drive_trigger();
    int n;
    n = source_xing(SORT_FIRST);
    for (int pos = 0; pos < 16; pos++) begin
      srt_top_rec_q[pos*REC_W+:REC_W] = (n < 0) ? REC_W'($urandom) : cand_rec(n, pos);
    end
    n = source_xing(MULT_FIRST);
    mlt_count_q = (n < 0) ? {13'($urandom), 32'($urandom)} : mult_of(n);
    n = source_xing(USED_FIRST);
    dec_used_q = (n < 0) ? NL'({$urandom, $urandom, $urandom, $urandom}) : used_of(n);
    n = source_xing(XCH_FIRST);
    xch_used = (n < 0) ? 2'($urandom) : xch_of(n);
    if (run_cycle >= 0 && run_cycle % XING >= PLAY_FIRST) spy_playback = play_of(run_cycle / XING);
    else spy_playback = 1'($urandom);
  endtask

  // RECORD WORDS
  function automatic logic [PM_W-1:0] record_word(input int n, input int w);
    logic [PM_W-1:0] d = '0;
    if (w == 0) begin
      for (int p = 0; p < PAIRS0; p++) begin
        d[p*PAIR_W+:PAIR_W] = {cand_rec(n, 2 * p + 1), cand_rec(n, 2 * p)};
      end
      d[PAIRS0*PAIR_W+:SMP_MULT_VEC_W] = mult_of(n);
      d[PAIRS0*PAIR_W+SMP_MULT_VEC_W+:SMP_BCID_W] = frame_bcid(n);
    end else begin
      for (int p = PAIRS0; p < 8; p++) begin
        d[(p-PAIRS0)*PAIR_W+:PAIR_W] = {cand_rec(n, 2 * p + 1), cand_rec(n, 2 * p)};
      end
    end
    if (w == USED_WORD) d[USED_LSB+:NL] = used_of(n);
    if (w == 0) d[XCH_LSB+:2] = xch_of(n);
    if (w == 0) d[PLAY_BIT] = play_of(n);
    return d;
  endfunction

  function automatic logic [REC_W-1:0] word_cand(input logic [PM_W-1:0] w0,
                                                  input logic [PM_W-1:0] w1, input int pos);
    int p = pos / 2;
    if (p < PAIRS0) return w0[p*PAIR_W+(pos%2)*REC_W+:REC_W];
    return w1[(p-PAIRS0)*PAIR_W+(pos%2)*REC_W+:REC_W];
  endfunction

  // Readout beat of a record from the data of its two words
  function automatic logic [63:0] word_beat(input logic [PM_W-1:0] w0, input logic [PM_W-1:0] w1,
                                            input int beat);
    logic [127:0] used;
    if (beat < 8) begin
      return {cand_field(word_cand(w0, w1, 2 * beat + 1)), cand_field(word_cand(w0, w1, 2 * beat))};
    end
    if (beat == 8) begin
      return {w0[PAIRS0*PAIR_W+SMP_MULT_VEC_W+:SMP_BCID_W], 4'd0, w0[PLAY_BIT], w0[XCH_LSB+:2],
              w0[PAIRS0*PAIR_W+:SMP_MULT_VEC_W]};
    end
    used = (USED_WORD == 0) ? 128'(w0[USED_LSB+:NL]) : 128'(w1[USED_LSB+:NL]);
    if (beat == 9) return used[63:0];
    return used[127:64];
  endfunction

  // EXTENDED HAMMING CODE
  int data_pos[DATA_W];  // code position of each data bit
  int data_at[256];  // data bit at each code position, -1 for h and unused

  initial begin
    int j;
    j = 0;
    for (int p = 0; p < 256; p++) data_at[p] = -1;
    for (int p = 1; j < DATA_W; p++) begin
      if ((p & (p - 1)) != 0) begin
        data_pos[j] = p;
        data_at[p] = j;
        j++;
      end
    end
  end

  function automatic bit is_codeword(input int w, input int c);
    return c == 0 || (w == 0 && COLS == 2);
  endfunction

  function automatic logic [255:0] encode(input logic [DATA_W-1:0] d);
    logic [7:0] h = '0;
    logic [255:0] col = '0;
    for (int j = 0; j < DATA_W; j++) if (d[j]) h ^= 8'(data_pos[j]);
    col[DATA_W-1:0] = d;
    col[DATA_W+:8] = h;
    col[255] = ^{d, h};
    return col;
  endfunction

  typedef struct {
    logic [DATA_W-1:0] data;
    int status;  // 0 clean, 1 corrected, 2 uncorrectable
  } decoded_t;

  function automatic decoded_t decode(input logic [255:0] col);
    decoded_t r;
    logic [7:0] s = col[DATA_W+:8];
    bit q = ^col;
    for (int j = 0; j < DATA_W; j++) if (col[j]) s ^= 8'(data_pos[j]);
    r.data = col[DATA_W-1:0];
    if (!q) begin
      r.status = (s == 0) ? 0 : 2;
    end else begin
      r.status = 1;
      if (data_at[s] >= 0) r.data[data_at[s]] = ~r.data[data_at[s]];
    end
    return r;
  endfunction

  // Memory word as the encoder must write it
  function automatic logic [PM_W-1:0] mem_image(input int n, input int w);
    logic [PM_W-1:0] d = record_word(n, w);
    logic [PM_W-1:0] img = '0;
    for (int c = 0; c < COLS; c++) begin
      if (is_codeword(w, c)) img[256*c+:256] = encode(d[DATA_W*c+:DATA_W]);
    end
    return img;
  endfunction

  // MACRO UPSETS
  // Bits are flipped in the macro model itself. A directed upset is kept by
  // record and word until the record is rewritten. In a soak, every word
  // written for records soak_from to soak_to gets an upset one cycle after
  // its write, one bit per codeword in word 0 and two bits in word 1.
  logic [PM_W-1:0] upset_rec[int];
  int soak_from = 32'h4000_0000;
  int soak_to = -1;
  logic upset_go = 1'b0;
  logic [7:0] upset_addr = '0;
  logic [PM_W-1:0] upset_bits = '0;
  logic soak_go = 1'b0;
  logic [7:0] soak_addr = '0;
  logic [PM_W-1:0] soak_bits = '0;

  function automatic logic [PM_W-1:0] soak_mask(input int n, input int w);
    logic [PM_W-1:0] m = '0;
    int b;
    for (int c = 0; c < COLS; c++) begin
      if (is_codeword(w, c)) begin
        b = int'(mix(n, 300 + 2 * c + w) % 256);
        m[256*c+b] = 1'b1;
        if (w == 1) m[256*c+(b+1+int'(mix(n, 310 + c)%255))%256] = 1'b1;
      end
    end
    return m;
  endfunction

  function automatic logic [PM_W-1:0] upset_mask(input int n, input int w);
    logic [PM_W-1:0] m = '0;
    if (n >= soak_from && n <= soak_to) m = soak_mask(n, w);
    if (upset_rec.exists(2 * n + w)) m ^= upset_rec[2*n+w];
    return m;
  endfunction

`define TB_L1_MACRO0 u_dut.u_rec.u_pipe_ram.g_macro.g_col[0].g_256.u_macro
`define TB_L1_MACRO1 u_dut.u_rec.u_pipe_ram.g_macro.g_col[1].g_256.u_macro

  if (1) begin : g_upset_col0
    always @(posedge clk) begin
      if (soak_go) begin
        `TB_L1_MACRO0.mem[soak_addr] <= `TB_L1_MACRO0.mem[soak_addr] ^ soak_bits[255:0];
      end
      if (upset_go) begin
        `TB_L1_MACRO0.mem[upset_addr] <= `TB_L1_MACRO0.mem[upset_addr] ^ upset_bits[255:0];
      end
    end
  end

  if (COLS == 2) begin : g_upset_col1
    always @(posedge clk) begin
      if (soak_go) begin
        `TB_L1_MACRO1.mem[soak_addr] <= `TB_L1_MACRO1.mem[soak_addr] ^ soak_bits[PM_W-1:256];
      end
      if (upset_go) begin
        `TB_L1_MACRO1.mem[upset_addr] <= `TB_L1_MACRO1.mem[upset_addr] ^ upset_bits[PM_W-1:256];
      end
    end
  end

`undef TB_L1_MACRO0
`undef TB_L1_MACRO1

  // Directed upset, applied at the edge after the next falling edge
  task automatic upset(input int n, input int w, input logic [PM_W-1:0] bits);
    @(negedge clk);
    upset_addr = {7'(n % 128), 1'(w)};
    upset_bits = bits;
    upset_go = 1'b1;
    @(negedge clk);
    upset_go = 1'b0;
    if (upset_rec.exists(2 * n + w)) upset_rec[2*n+w] ^= bits;
    else upset_rec[2*n+w] = bits;
  endtask

  // PIPELINE MEMORY WRITES
  // Every word written is a codeword per data column with zero padding, and
  // a record of crossing 0 or later must equal its encoded record.
  always @(posedge clk) begin
    logic [PM_W-1:0] wdata;
    decoded_t d;
    int w;
    int n;
    soak_go <= 1'b0;
    if (rst_n && u_dut.u_rec.u_pipe_ram.ce && u_dut.u_rec.u_pipe_ram.we) begin
      wdata = u_dut.u_rec.u_pipe_ram.wdata;
      w = int'(u_dut.u_rec.u_pipe_ram.addr[0]);
      n = cur_xing() - 2;
      for (int c = 0; c < COLS; c++) begin
        if (!is_codeword(w, c)) begin
          if (wdata[256*c+:256] != '0) begin
            error($sformatf("word %0d column %0d written non-zero", w, c));
          end
        end else begin
          d = decode(wdata[256*c+:256]);
          if (d.status != 0) begin
            error($sformatf("word %0d column %0d written with a code error", w, c));
          end
        end
      end
      if (n >= 0 && tim_run) begin
        if (u_dut.u_rec.u_pipe_ram.addr != {7'(n % 128), 1'(w)}) begin
          error($sformatf("pipeline address %0d written in crossing %0d",
                          u_dut.u_rec.u_pipe_ram.addr, n + 2));
        end else if (wdata !== mem_image(n, w)) begin
          error($sformatf("record %0d word %0d written as %h, expected %h", n, w, wdata,
                          mem_image(n, w)));
        end
        upset_rec.delete(2 * (n - 128) + w);
        if (n >= soak_from && n <= soak_to) begin
          soak_go <= 1'b1;
          soak_addr <= u_dut.u_rec.u_pipe_ram.addr;
          soak_bits <= soak_mask(n, w);
        end
      end
    end
  end

  // REFERENCE MODEL
  // Port time: an L1A or ECR of cycle s is the port sample, which the
  // timing unit passes on in cycle s + 1.
  typedef struct {
    logic [63:0] data;
    logic last;
    logic mem;  // record beat of a written record
    logic par;  // its first read finds a parity error
    int window;
  } beat_t;

  typedef struct {
    int cycle;  // counting cycle
    bit unc;
    logic [31:0] addr;
  } ecc_event_t;

  beat_t expected[$];
  int stored = 0;  // events stored in this cycle
  int stored_prev = 0;
  int accepted_prev = 0;
  int last_prev = 0;
  int evcnt = 0;
  bit lost = 1'b0;
  int ovf = 0;  // L1_OVF after the last edge
  bit sticky = 1'b0;  // L1_STICKY.OVERFLOW after the last edge
  bit refused_d1 = 1'b0;  // port L1A of the cycle before refused
  int seen_xing = -1;
  int cfg_latency = 100;
  int cfg_window = 1;
  int cfg_thr = 6;
  int act_latency = 100;
  int act_window = 1;
  int thr_prev = 6;
  bit filled_prev = 1'b0;
  int events_out = 0;
  int beats_out = 0;
  int refused_total = 0;
  int accepted_total = 0;
  bit port_l1a = 1'b0;
  bit port_ecr = 1'b0;

  // Error protection state
  ecc_event_t ecc_due[$];
  int ecc_corr = 0;
  int ecc_unc = 0;
  int par_cnt = 0;
  logic [31:0] ecc_addr = '0;
  logic [3:1] sticky_err = '0;
  logic [31:0] inj_reg = '0;
  bit inj_pend = 1'b0;  // armed and not yet given to a copy
  bit par_pend = 1'b0;
  logic [31:0] inj_arm = '0;
  logic [31:0] par_arm = '0;
  int inj_skip = 0;  // reads of its word the armed flip lets pass
  int inj_until = -1;  // cycle of the read that takes the flip
  int par_until = -1;  // cycle of the derandomizer write that takes it
  int raw_corr = 0;  // corrected codewords since the soak began, unsaturated
  int raw_unc = 0;
  int last_ecc_cycle = -1;
  int last_par_cycle = -1;
  int par_waiting = 0;  // parity errors of beats not yet offered

  // Copy schedule of stored events: the cycle each one is copied in, its
  // beats, and the copy cycles of its written records
  int copy_done_at[$];
  int copy_beats[$];
  bit copy_cycle_at[int];

  function automatic int cur_xing();
    return (run_cycle < 0) ? -1 : run_cycle / XING;
  endfunction

  // Reads of one written record word by a copy, with any armed flip, giving
  // the data written to the derandomizer and the errors it counts
  task automatic model_read(input int t, input int r, input int n, input int w,
                            output logic [PM_W-1:0] data, inout logic [1:0] flags,
                            inout int par_beat);
    logic [PM_W-1:0] img;
    decoded_t d;
    ecc_event_t e;
    int col;
    img = mem_image(n, w) ^ upset_mask(n, w);
    if (inj_pend && int'(inj_arm[SMP_L1_INJ_WORD]) == w) begin
      if (inj_skip > 0) begin
        inj_skip--;
      end else begin
        col = int'(inj_arm[SMP_L1_INJ_COL]);
        img[256*col+int'(inj_arm[SMP_L1_INJ_BIT_LSB+:8])] ^= 1'b1;
        if (inj_arm[SMP_L1_INJ_DOUBLE]) img[256*col+int'(inj_arm[SMP_L1_INJ_BIT2_LSB+:8])] ^= 1'b1;
        inj_pend = 1'b0;
        inj_until = xing_cycle(t + 1, 2 + 2 * r + w);
      end
    end
    data = '0;
    for (int c = 0; c < COLS; c++) begin
      if (is_codeword(w, c)) begin
        d = decode(img[256*c+:256]);
        data[DATA_W*c+:DATA_W] = d.data;
        if (d.status != 0) begin
          e.cycle = xing_cycle(t + 1, 5 + 2 * r + w);
          e.unc = d.status == 2;
          e.addr = '0;
          e.addr[SMP_L1_ECC_ADDR_XING_LSB+:7] = 7'(n % 128);
          e.addr[SMP_L1_ECC_ADDR_WORD] = 1'(w);
          e.addr[SMP_L1_ECC_ADDR_COL] = 1'(c);
          e.addr[SMP_L1_ECC_ADDR_UNCORRECTABLE] = e.unc;
          ecc_due.push_back(e);
          flags[d.status-1] = 1'b1;
        end
      end
    end
    if (par_pend && int'(par_arm[SMP_L1_INJ_WORD]) == w) begin
      par_pend = 1'b0;
      par_until = xing_cycle(t + 1, 4 + 2 * r + w);
      par_beat = (w == 0) ? 0 : WORD1_BEAT;
      par_waiting++;
    end
  endtask

  task automatic model_ttc(input bit ovf_write, input bit sticky_clear);
    int t;
    int n;
    int par_beat;
    bit refused;
    logic [1:0] flags;
    logic played;
    logic [PM_W-1:0] rd[2];
    beat_t head;
    beat_t recs[$];
    beat_t b;
    refused = 1'b0;
    if (port_ecr) evcnt = 0;
    t = cur_xing();
    if (port_l1a && tim_run && t >= 0 && seen_xing != t) begin
      seen_xing = t;
      if (stored == 8) begin
        refused = 1'b1;
        refused_total++;
        lost = 1'b1;
      end else begin
        flags = '0;
        played = 1'b0;
        recs.delete();
        if (inj_pend && t - act_latency + act_window - 1 < 0) inj_waited++;
        for (int r = 0; r < act_window; r++) begin
          n = t - act_latency + r;
          par_beat = -1;
          if (n >= 0) begin
            model_read(t, r, n, 0, rd[0], flags, par_beat);
            model_read(t, r, n, 1, rd[1], flags, par_beat);
            played |= rd[0][PLAY_BIT];
            copy_cycle_at[xing_cycle(t+1, 4+2*r)] = 1'b1;
            copy_cycle_at[xing_cycle(t+1, 5+2*r)] = 1'b1;
          end
          for (int k = 0; k < RB; k++) begin
            b.data = (n >= 0) ? word_beat(rd[0], rd[1], k) : '0;
            b.last = (r == act_window - 1) && (k == RB - 1);
            b.mem = n >= 0;
            b.par = k == par_beat;
            b.window = act_window;
            recs.push_back(b);
          end
        end
        head.data = '0;
        head.data[23:0] = 24'(evcnt);
        head.data[35:24] = 12'(bc_of(t));
        head.data[37:36] = 2'(act_window);
        head.data[46:40] = 7'(act_latency);
        head.data[48] = lost;
        head.data[49] = (t - act_latency) < 0;
        head.data[50] = flags[0];
        head.data[51] = flags[1];
        head.data[52] = played;
        play_headers[played]++;
        head.last = 1'b0;
        head.mem = 1'b0;
        head.par = 1'b0;
        head.window = act_window;
        expected.push_back(head);
        foreach (recs[i]) expected.push_back(recs[i]);
        copy_done_at.push_back(xing_cycle(t + 1, 2 * act_window + 4));
        copy_beats.push_back(1 + act_window * RB);
        lost = 1'b0;
        accepted_prev = 1;
        accepted_total++;
      end
      evcnt = (evcnt + 1) % (1 << 24);
    end

    // The refusal of the port L1A of the cycle before is counted at the edge
    // that ends this cycle. A write in this cycle clears L1_OVF at that edge
    // and the refusal is counted after the clear, and it keeps the flag set
    // whatever W1C meets it.
    if (ovf_write) ovf = int'(refused_d1);
    else if (refused_d1 && ovf < 65535) ovf++;
    sticky = (sticky && !sticky_clear) || refused_d1;
    refused_d1 = refused;
  endtask

  // Counts of this cycle. A counter write clears at the end of its first
  // access cycle, and an error counted in that cycle or in the completing
  // cycle is counted after the clear.
  task automatic model_errors(input bit ecc_write, input bit par_write, input logic [3:1] w1c,
                              input bit par_now);
    logic [3:1] set = '0;
    ecc_event_t e;
    if (ecc_write) begin
      ecc_corr = 0;
      ecc_unc = 0;
    end
    while (ecc_due.size() != 0 && ecc_due[0].cycle <= cycle) begin
      e = ecc_due.pop_front();
      if (e.cycle != cycle) begin
        error($sformatf("codeword error due in cycle %0d not counted", e.cycle));
      end
      ecc_events++;
      last_ecc_cycle = cycle;
      ecc_addr = e.addr;
      if (e.unc) begin
        set[2] = 1'b1;
        raw_unc++;
        if (ecc_unc < 65535) ecc_unc++;
      end else begin
        set[1] = 1'b1;
        raw_corr++;
        if (ecc_corr < 65535) ecc_corr++;
      end
    end
    if (par_write) par_cnt = 0;
    if (par_now) begin
      set[3] = 1'b1;
      par_events++;
      par_waiting--;
      last_par_cycle = cycle;
      if (par_cnt < 65535) par_cnt++;
    end
    sticky_err = (sticky_err & ~w1c) | set;
  endtask

  function automatic bit inj_pend_now();
    return inj_pend || cycle <= inj_until;
  endfunction

  function automatic bit par_pend_now();
    return par_pend || cycle <= par_until;
  endfunction

  function automatic logic [31:0] ecc_cnt_word();
    return {16'(ecc_unc), 16'(ecc_corr)};
  endfunction

  // STIMULUS CONTROL
  int l1a_permille = 50;  // per crossing
  bit l1a_every = 1'b0;
  int ecr_permille = 0;
  int ready_permille = 1000;
  int stall_left = 0;
  int stall_permille = 0;
  int stall_max = 0;
  int l1a_cycle = 0;  // cycle of the crossing that gets the L1A
  bit l1a_double = 1'b0;
  bit quiet = 1'b0;
  int l1a_burst_end = -1;  // L1A in every cycle up to this one
  bit l1a_at[int];  // directed L1As by cycle, also while quiet
  bit cmd_unmodelled = 1'b0;  // the next L1_CMD was put into the model by hand

  // REGISTER ACCESS, one per cycle, applied by the main loop
  bit reg_pending = 1'b0;
  bit reg_write;
  logic [9:0] reg_addr;
  logic [31:0] reg_wdata;
  logic [31:0] reg_wmask;
  bit reg_done = 1'b0;
  logic [31:0] reg_rdata;
  bit reg_refused;

  task automatic reg_access(input bit write, input logic [9:0] addr, input logic [31:0] data,
                            input logic [31:0] mask, output logic [31:0] rdata, output bit refused);
    reg_write = write;
    reg_addr = addr;
    reg_wdata = data;
    reg_wmask = mask;
    reg_done = 1'b0;
    reg_pending = 1'b1;
    while (!reg_done) @(posedge clk);
    rdata = reg_rdata;
    refused = reg_refused;
  endtask

  // Field of a masked register write
  function automatic int merge_field(input int old, input int lsb, input int width);
    logic [31:0] field = ((32'd1 << width) - 32'd1) << lsb;
    logic [31:0] merged = ((32'(old) << lsb) & ~reg_wmask) | (reg_wdata & reg_wmask);
    return int'((merged & field) >> lsb);
  endfunction

  task automatic write_cfg(input int latency, input int window, input int thr, input bit legal);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b1, REG_CFG, 32'(latency) | (32'(window) << 8) | (32'(thr) << 12), '1, rdata,
               refused);
    if (refused == legal) error($sformatf("L1_CFG %0d/%0d/%0d refused %0b", latency, window, thr,
                                          refused));
  endtask

  task automatic check_reg(input logic [9:0] addr, input logic [31:0] want, input string what);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b0, addr, '0, '0, rdata, refused);
    if (rdata !== want) error($sformatf("%s read %h, expected %h", what, rdata, want));
  endtask

  task automatic write_reg(input logic [9:0] addr, input logic [31:0] data,
                           input logic [31:0] mask);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b1, addr, data, mask, rdata, refused);
  endtask

  task automatic read_reg(input logic [9:0] addr);
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b0, addr, '0, '0, rdata, refused);
  endtask

  // MAIN LOOP
  // Inputs change and outputs are checked at the falling edge, so both
  // belong to the cycle that ends at the next rising edge.
  logic [63:0] held_data;
  bit held_last;
  bit held = 1'b0;
  bit first_after_reset = 1'b0;
  bit sticky_d1 = 1'b0;
  bit sticky_d2 = 1'b0;
  logic [3:1] sticky_err_d1 = '0;
  logic [3:1] sticky_err_d2 = '0;
  int run_start = -1;  // cycle of the first strobe after a BCR
  bit timing_on = 1'b0;
  int live_reads = 0;

  // READOUT RATE
  // ro_tvalid must be high in cycle c when the events copied by cycle c - 2
  // have more beats than were transferred before c, unless c - 2 is a copy
  // cycle of a written record and the next beat is a record beat of a
  // written record. Cycle c is then in the shadow of that copy cycle.
  // Otherwise ro_tvalid must be low.
  int copied = 0;  // beats of the events copied by this cycle, since reset
  int copied_d1 = 0;
  int copied_d2 = 0;
  bit copy_now;
  bit copy_d1 = 1'b0;
  bit copy_d2 = 1'b0;
  int sent = 0;  // beats transferred since reset before this cycle
  bit measure = 1'b0;
  int rate_cycles[1:3] = '{0, 0, 0};  // ro_tready high and a copied beat waiting
  int rate_beats[1:3] = '{0, 0, 0};
  int rate_excused[1:3] = '{0, 0, 0};  // of those, cycles a copy may cost
  int rate_events[1:3] = '{0, 0, 0};

  task automatic reset_rate();
    copy_done_at.delete();
    copy_beats.delete();
    copy_cycle_at.delete();
    copied = 0;
    copied_d1 = 0;
    copied_d2 = 0;
    copy_d1 = 1'b0;
    copy_d2 = 1'b0;
    sent = 0;
  endtask

  task automatic check_rate();
    bit waiting;
    bit excused;
    while (copy_done_at.size() != 0 && copy_done_at[0] <= cycle) begin
      void'(copy_done_at.pop_front());
      copied += copy_beats.pop_front();
    end
    copy_now = copy_cycle_at.exists(cycle);
    if (copy_now) copy_cycle_at.delete(cycle);
    waiting = copied_d2 > sent;
    excused = copy_d2 && expected.size() != 0 && expected[0].mem;
    if (waiting && !excused && ro_tvalid !== 1'b1) begin
      error($sformatf("no beat offered with %0d copied beats two cycles ago and %0d sent",
                      copied_d2, sent));
    end
    if (!waiting && ro_tvalid !== 1'b0) begin
      error($sformatf("beat offered with %0d copied beats two cycles ago and %0d sent", copied_d2,
                      sent));
    end
    if (measure && waiting && ro_tready) begin
      rate_cycles[expected[0].window]++;
      if (ro_tvalid) rate_beats[expected[0].window]++;
      if (excused) rate_excused[expected[0].window]++;
      if (ro_tvalid && ro_tlast) rate_events[expected[0].window]++;
    end
    copied_d2 = copied_d1;
    copied_d1 = copied;
    copy_d2 = copy_d1;
    copy_d1 = copy_now;
  endtask

  // Every register shows the model after the previous cycle. A beat read
  // ahead while ro_tready holds the one before it counts its parity error
  // before it is offered, so the parity count is not compared while such a
  // beat waits.
  task automatic check_live_read(input logic [9:0] addr, input logic [31:0] rdata,
                                 input bit busy_now);
    logic [31:0] want;
    logic [31:0] mask = '1;
    case (addr)
      REG_STATUS:
      want = {24'd0, par_pend_now(), inj_pend_now(), cur_xing() >= FILL_XINGS, busy_now,
              4'(stored)};
      REG_EVCNT: want = 32'(evcnt);
      REG_OVF: want = 32'(ovf);
      REG_STICKY: begin
        want = {28'd0, sticky_err, sticky};
        if (par_waiting > 0) mask = 32'hFFFF_FFF7;
      end
      REG_ECC_CNT: want = ecc_cnt_word();
      REG_PAR_CNT: begin
        want = 32'(par_cnt);
        if (par_waiting > 0) mask = '0;
      end
      REG_ECC_ADDR: want = ecc_addr;
      REG_INJ: want = inj_reg;
      REG_CMD: want = '0;
      default: return;
    endcase
    live_reads++;
    if ((rdata & mask) !== (want & mask)) begin
      error($sformatf("register %0d read %h in traffic, expected %h", addr, rdata, want));
    end
  endtask

  // Refusal of an L1_INJ write, judged on the value it would leave
  function automatic bit inj_refused(input logic [31:0] value);
    if (inj_pend_now() || par_pend_now()) return 1'b1;
    if (value[SMP_L1_INJ_DOUBLE] &&
        value[SMP_L1_INJ_BIT2_LSB+:8] == value[SMP_L1_INJ_BIT_LSB+:8]) return 1'b1;
    if (COLS == 1 && value[SMP_L1_INJ_COL]) return 1'b1;
    if (COLS == 2 && value[SMP_L1_INJ_COL] && value[SMP_L1_INJ_WORD]) return 1'b1;
    return 1'b0;
  endfunction

  initial forever begin
    bit ovf_write;
    bit sticky_clear;
    bit busy_expect;
    bit ecc_write;
    bit par_write;
    bit par_now;
    bit refuse_want;
    logic [3:1] err_clear;
    logic [31:0] value;
    beat_t b;
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      error("watchdog");
      finish();
    end

    // timing unit
    if (!rst_n) begin
      run_cycle = -1;
      timing_on = 1'b0;
      tim_run = 1'b0;
      tim_phase = '0;
    end else if (timing_on) begin
      tim_run = 1'b1;
      if (cycle >= run_start) begin
        run_cycle = cycle - run_start;
        tim_phase = 4'(run_cycle % XING);
      end else begin
        tim_phase = 4'(XING - (run_start - cycle));
      end
    end
    tim_strobe = tim_run && run_cycle >= 0 && (run_cycle % XING == 0);
    tim_last = tim_run && (tim_phase == 4'd10);
    tim_bc = 12'(bc_of((run_cycle < 0) ? 0 : cur_xing()));
    drive_trigger();

    // TTC pulses of the timing unit, one cycle after the port
    tim_l1a = rst_n && port_l1a;
    tim_ecr = rst_n && port_ecr;

    // readout output of this cycle
    par_now = 1'b0;
    if (!rst_n) begin
      if (ro_tvalid !== 1'b0) error("ro_tvalid in reset");
      if (busy !== 1'b1) error("busy low in reset");
      held = 1'b0;
      reset_rate();
    end else begin
      check_rate();
      if (held && (ro_tvalid !== 1'b1 || ro_tdata !== held_data || ro_tlast !== held_last)) begin
        error("beat changed while it waited");
      end
      busy_expect = (stored_prev >= thr_prev) || !filled_prev;
      if (busy !== busy_expect) begin
        error($sformatf("busy %0b, expected %0b (stored %0d)", busy, busy_expect, stored_prev));
      end
      par_now = ro_tvalid && !held && expected.size() != 0 && expected[0].par;
    end

    // stored events of this cycle
    stored = stored + accepted_prev - last_prev;
    accepted_prev = 0;
    last_prev = 0;
    stored_prev = stored;
    thr_prev = cfg_thr;
    filled_prev = cur_xing() >= FILL_XINGS;

    // crossing values for L1As
    if (tim_strobe) begin
      act_latency = cfg_latency;
      act_window = cfg_window;
    end

    // port pulses of this cycle
    port_l1a = 1'b0;
    port_ecr = 1'b0;
    if (rst_n && !quiet) begin
      if (run_cycle >= 0 && tim_phase == 4'(l1a_cycle)) begin
        if (l1a_every || $urandom_range(999) < l1a_permille) port_l1a = 1'b1;
      end else if (l1a_double && $urandom_range(99) < 3) begin
        port_l1a = 1'b1;
      end
      if ($urandom_range(999) < ecr_permille) port_ecr = 1'b1;
    end else if (first_after_reset) begin
      port_l1a = 1'b1;
    end
    if (rst_n && (cycle <= l1a_burst_end || l1a_at.exists(cycle))) port_l1a = 1'b1;

    if (tim_last) l1a_cycle = $urandom_range(10);

    // ready with long stalls
    if (stall_left > 0) begin
      stall_left--;
      ro_tready = 1'b0;
    end else if ($urandom_range(999) < stall_permille) begin
      stall_left = $urandom_range(stall_max);
      ro_tready = 1'b0;
    end else begin
      ro_tready = $urandom_range(999) < ready_permille;
    end

    // register access
    rbus_l1_wr = 1'b0;
    ovf_write = 1'b0;
    sticky_clear = 1'b0;
    ecc_write = 1'b0;
    par_write = 1'b0;
    err_clear = '0;
    if (reg_pending && rst_n) begin
      rbus_addr = reg_addr;
      rbus_wdata = reg_wdata;
      rbus_wmask = reg_wmask;
      rbus_l1_wr = reg_write;
      ovf_write = reg_write && reg_addr == REG_OVF && reg_wmask != 0;
      sticky_clear = reg_write && reg_addr == REG_STICKY && reg_wdata[0] && reg_wmask[0];
      ecc_write = reg_write && reg_addr == REG_ECC_CNT && reg_wmask != 0;
      par_write = reg_write && reg_addr == REG_PAR_CNT && reg_wmask != 0;
      if (reg_write && reg_addr == REG_STICKY) err_clear = reg_wdata[3:1] & reg_wmask[3:1];
    end else begin
      rbus_addr = 10'($urandom_range(9));
      rbus_wdata = $urandom;
      rbus_wmask = $urandom;
    end
    #1;
    if (reg_pending && rst_n) begin
      reg_rdata = rbus_l1_rdata;
      reg_refused = rbus_l1_refuse;
      reg_pending = 1'b0;
      reg_done = 1'b1;
      if (!reg_write) check_live_read(reg_addr, rbus_l1_rdata, busy_expect);
      if (reg_write && reg_addr == REG_CFG && !rbus_l1_refuse) begin
        cfg_latency = merge_field(cfg_latency, 0, 7);
        cfg_window = merge_field(cfg_window, 8, 2);
        cfg_thr = merge_field(cfg_thr, 12, 3);
      end
      if (reg_write && reg_addr == REG_INJ) begin
        value = ((inj_reg & ~reg_wmask) | (reg_wdata & reg_wmask)) & 32'h0007_FFFF;
        refuse_want = inj_refused(value);
        if (rbus_l1_refuse !== refuse_want) begin
          error($sformatf("L1_INJ write %h refused %b, expected %b", value, rbus_l1_refuse,
                          refuse_want));
        end
        if (refuse_want) inj_refusals++;
        else inj_reg = value;
      end
      if (reg_write && reg_addr inside {REG_STICKY, REG_ECC_CNT, REG_PAR_CNT, REG_CMD} &&
          rbus_l1_refuse !== 1'b0) begin
        error($sformatf("write to register %0d refused", reg_addr));
      end
      if (reg_write && reg_addr == REG_CMD && !cmd_unmodelled) begin
        if (reg_wdata[SMP_L1_CMD_INJ] && reg_wmask[SMP_L1_CMD_INJ]) begin
          inj_pend = 1'b1;
          inj_arm = inj_reg;
          inj_skip = 0;
        end
        if (reg_wdata[SMP_L1_CMD_PAR] && reg_wmask[SMP_L1_CMD_PAR]) begin
          par_pend = 1'b1;
          par_arm = inj_reg;
        end
      end
      if (reg_write && reg_addr == REG_CMD) cmd_unmodelled = 1'b0;
    end
    // The refusal is judged in write cycles only. The register file takes it
    // together with its own write strobe, so it is free in every other cycle.
    if (rst_n) begin
      model_ttc(ovf_write, sticky_clear);
      model_errors(ecc_write, par_write, err_clear, par_now);
    end
    if (rst_n && sticky == sticky_d1 && sticky == sticky_d2 && l1_irq[0] !== sticky) begin
      error("l1_irq[0] differs from L1_STICKY.OVERFLOW");
    end
    for (int k = 1; k <= 2; k++) begin
      if (rst_n && sticky_err_d1[k] == sticky_err_d2[k] && l1_irq[k] !== sticky_err_d1[k]) begin
        error($sformatf("l1_irq[%0d] differs from L1_STICKY bit %0d", k, k));
      end
    end
    sticky_d2 = sticky_d1;
    sticky_d1 = sticky;
    sticky_err_d2 = sticky_err_d1;
    sticky_err_d1 = sticky_err;
    first_after_reset = 1'b0;

    // transfer at the next edge
    if (rst_n && ro_tvalid && ro_tready) begin
      if (expected.size() == 0) begin
        error($sformatf("unexpected beat %h", ro_tdata));
      end else begin
        b = expected.pop_front();
        if (ro_tdata !== b.data || ro_tlast !== b.last) begin
          error($sformatf("beat %h last %0b, expected %h last %0b", ro_tdata, ro_tlast, b.data,
                          b.last));
        end
        if (b.par && held) par_held++;
        beats_out++;
        sent++;
        if (b.last) begin
          events_out++;
          last_prev = 1;
        end
      end
    end
    held = rst_n && ro_tvalid && !ro_tready;
    held_data = ro_tdata;
    held_last = ro_tlast;
  end

  // SEQUENCE
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Returns after the rising edge that ends cycle c
  task automatic wait_until(input int c);
    while (cycle < c) @(posedge clk);
  endtask

  task automatic start_timing();
    run_start = cycle + 1 + $urandom_range(10);
    timing_on = 1'b1;
  endtask

  function automatic int xing_cycle(input int xing, input int phase);
    return run_start + xing * XING + phase;
  endfunction

  task automatic reset_model();
    expected.delete();
    stored = 0;
    stored_prev = 0;
    accepted_prev = 0;
    last_prev = 0;
    evcnt = 0;
    lost = 1'b0;
    ovf = 0;
    sticky = 1'b0;
    refused_d1 = 1'b0;
    sticky_d1 = 1'b0;
    sticky_d2 = 1'b0;
    seen_xing = -1;
    cfg_latency = 100;
    cfg_window = 1;
    cfg_thr = 6;
    act_latency = 100;
    act_window = 1;
    thr_prev = 6;
    filled_prev = 1'b0;
    ecc_due.delete();
    ecc_corr = 0;
    ecc_unc = 0;
    par_cnt = 0;
    ecc_addr = '0;
    sticky_err = '0;
    sticky_err_d1 = '0;
    sticky_err_d2 = '0;
    inj_reg = '0;
    inj_pend = 1'b0;
    par_pend = 1'b0;
    inj_skip = 0;
    inj_until = -1;
    par_until = -1;
    par_waiting = 0;
    upset_rec.delete();
    reset_rate();
  endtask

  // A register read checked against the model in the cycle of the read
  task automatic poll();
    logic [9:0] addrs[8] = '{
        REG_STATUS,
        REG_EVCNT,
        REG_OVF,
        REG_STICKY,
        REG_ECC_CNT,
        REG_PAR_CNT,
        REG_ECC_ADDR,
        REG_INJ
    };
    logic [31:0] rdata;
    bit refused;
    reg_access(1'b0, addrs[$urandom_range(7)], '0, '0, rdata, refused);
  endtask

  task automatic traffic(input int cycles);
    int stop = cycle + cycles;
    while (cycle < stop) begin
      poll();
      wait_cycles($urandom_range(4));
    end
  endtask

  task automatic drain(input int limit);
    int n = 0;
    while ((expected.size() != 0 || stored != 0) && n < limit) begin
      if (n % 4 == 0) poll();
      else @(posedge clk);
      n++;
    end
    if (expected.size() != 0) error($sformatf("%0d beats never left", expected.size()));
  endtask

  // Error registers and l1_irq against the model, with nothing in flight
  task automatic check_errors(input string what);
    check_reg(REG_ECC_CNT, ecc_cnt_word(), {what, ": L1_ECC_CNT"});
    check_reg(REG_PAR_CNT, 32'(par_cnt), {what, ": L1_PAR_CNT"});
    check_reg(REG_ECC_ADDR, ecc_addr, {what, ": L1_ECC_ADDR"});
    check_reg(REG_STICKY, {28'd0, sticky_err, sticky}, {what, ": L1_STICKY"});
    if (l1_irq !== {sticky_err, sticky}) begin
      error($sformatf("%s: l1_irq %b, expected %b", what, l1_irq, {sticky_err, sticky}));
    end
  endtask

  task automatic check_status();
    wait_cycles(3);
    check_reg(REG_OVF, 32'(ovf), "L1_OVF");
    check_reg(REG_EVCNT, 32'(evcnt), "L1_EVCNT");
    check_reg(REG_CFG, 32'(latency_window_thr()), "L1_CFG");
    check_reg(REG_INJ, inj_reg, "L1_INJ");
    check_errors("status");
  endtask

  function automatic int latency_window_thr();
    return cfg_latency | (cfg_window << 8) | (cfg_thr << 12);
  endfunction

  // One traffic segment: window, latency, threshold, rates and stalls
  task automatic segment(input int window, input int latency, input int thr, input int l1a_pm,
                         input bit every, input int ready_pm, input int stall_pm,
                         input int stall_len, input int ecr_pm, input int crossings);
    quiet = 1'b1;
    wait_cycles(2);
    write_cfg(latency, window, thr, 1'b1);
    l1a_permille = l1a_pm;
    l1a_every = every;
    ready_permille = ready_pm;
    stall_permille = stall_pm;
    stall_max = stall_len;
    ecr_permille = ecr_pm;
    quiet = 1'b0;
    traffic(crossings * XING);
    quiet = 1'b1;
    ready_permille = 1000;
    stall_permille = 0;
    drain(200000);
    check_status();
  endtask

  // INJECTION
  function automatic logic [31:0] inj_value(input int w, input int c, input int bit1,
                                            input int bit2, input bit dbl);
    logic [31:0] v = '0;
    v[SMP_L1_INJ_BIT_LSB+:8] = 8'(bit1);
    v[SMP_L1_INJ_BIT2_LSB+:8] = 8'(bit2);
    v[SMP_L1_INJ_COL] = 1'(c);
    v[SMP_L1_INJ_WORD] = 1'(w);
    v[SMP_L1_INJ_DOUBLE] = dbl;
    return v;
  endfunction

  task automatic arm(input logic [31:0] value, input logic [1:0] cmd);
    write_reg(REG_INJ, value, '1);
    if (inj_reg !== value) error($sformatf("L1_INJ %h not taken", value));
    write_reg(REG_CMD, 32'(cmd), '1);
  endtask

  // L1A two crossings ahead in a random cycle
  task automatic fire(output int t);
    t = cur_xing() + 2;
    l1a_at[xing_cycle(t, $urandom_range(10))] = 1'b1;
  endtask

  // Until every count of the copy of an L1A in crossing t is made
  task automatic settle(input int t, input int window);
    wait_until(xing_cycle(t + 1, 2 * window + 6));
    l1a_at.delete();
  endtask

  task automatic random_cfg();
    int window = 1 + $urandom_range(2);
    write_cfg(window + 1 + $urandom_range(126 - window), window, 7, 1'b1);
  endtask

  // One pipeline flip, checked in the event, the counters, the address, the
  // sticky flags and l1_irq, after which the flags are cleared again
  task automatic inject(input int w, input int c, input int bit1, input int bit2, input bit dbl,
                        input bit twice);
    int t;
    if ($urandom_range(7) == 0) random_cfg();
    arm(inj_value(w, c, bit1, bit2, dbl), 2'b01);
    read_reg(REG_STATUS);
    if (twice) write_reg(REG_CMD, 32'd1, 32'h0000_00FF);
    fire(t);
    settle(t, cfg_window);
    read_reg(REG_STATUS);
    check_errors($sformatf("flip of word %0d column %0d bits %0d/%0d double %0b", w, c, bit1, bit2,
                           dbl));
    write_reg(REG_STICKY, 32'h0000_0006, 32'h0000_000F);
    if (dbl) inj_double++;
    else inj_single++;
  endtask

  // One parity flip, with the stream free, slow or stalled
  task automatic inject_parity(input int w, input int c, input int mode);
    int t;
    arm(inj_value(w, c, $urandom_range(255), 0, 1'b0), 2'b10);
    read_reg(REG_STATUS);
    ready_permille = (mode == 0) ? 1000 : (mode == 1) ? 300 : 40;
    fire(t);
    settle(t, cfg_window);
    drain(20000);
    ready_permille = 1000;
    check_errors($sformatf("parity flip of word %0d column %0d", w, c));
    write_reg(REG_STICKY, 32'h0000_0008, 32'h0000_000F);
    inj_parity++;
  endtask

  // An access whose first access cycle is cycle c
  task automatic access_at(input int c, input bit write, input logic [9:0] addr,
                           input logic [31:0] data, input logic [31:0] mask);
    logic [31:0] rdata;
    bit refused;
    if (cycle >= c) error($sformatf("access for cycle %0d placed too late", c));
    wait_until(c - 1);
    reg_access(write, addr, data, mask, rdata, refused);
  endtask

  // Error counted in cycle 5 of crossing t + 1 (word 0 of the only record)
  // with a counter write or W1C placed at an offset from it. A single flip
  // gives a corrected error and a double flip an uncorrectable one.
  task automatic placed_error(input logic [9:0] addr, input logic [31:0] data, input int offset,
                              input bit dbl, input int want_count, input bit want_sticky,
                              input string what);
    int t;
    int c;
    int b;
    int count;
    b = $urandom_range(245);
    write_cfg(10, 1, 7, 1'b1);
    arm(inj_value(0, 0, b, b + 1, dbl), 2'b01);
    fire(t);
    c = xing_cycle(t + 1, 5);
    access_at(c + offset, 1'b1, addr, data, '1);
    settle(t, 1);
    if (last_ecc_cycle != c) error($sformatf("%s: error counted in cycle %0d, not %0d", what,
                                             last_ecc_cycle, c));
    count = dbl ? ecc_unc : ecc_corr;
    if (count != want_count || sticky_err[dbl ? 2 : 1] != want_sticky) begin
      error($sformatf("%s: model gives %0d and sticky %0b", what, count, sticky_err[dbl ? 2 : 1]));
    end
    check_errors(what);
    write_reg(REG_STICKY, 32'h0000_000E, '1);
    write_reg(REG_ECC_CNT, '0, '1);
    timed_cases++;
  endtask

  // Corrected errors in both words of one record, counted in cycles 5 and 6
  // of crossing t + 1, with an L1_ECC_CNT write placed at an offset from the
  // first of them
  task automatic placed_pair(input int offset, input int want_count, input string what);
    int t;
    int n;
    int c;
    write_cfg(12, 1, 7, 1'b1);
    t = cur_xing() + 3;
    n = t - 12;
    upset(n, 0, flip(0, $urandom_range(246)));
    upset(n, 1, flip(0, $urandom_range(246)));
    if (cur_xing() >= t) error("upset placed too late");
    l1a_at[xing_cycle(t, $urandom_range(10))] = 1'b1;
    c = xing_cycle(t + 1, 5);
    access_at(c + offset, 1'b1, REG_ECC_CNT, '0, '1);
    settle(t, 1);
    if (last_ecc_cycle != c + 1) error($sformatf("%s: last error counted in cycle %0d, not %0d",
                                                 what, last_ecc_cycle, c + 1));
    if (ecc_corr != want_count) error($sformatf("%s: model gives %0d", what, ecc_corr));
    check_errors(what);
    write_reg(REG_STICKY, 32'h0000_000E, '1);
    write_reg(REG_ECC_CNT, '0, '1);
    upsets_read++;
    timed_cases++;
  endtask

  // Refusals counted in the setup, first access or completing cycle of an
  // L1_OVF write or a W1C of OVERFLOW, one for each bit of where ({completing,
  // first, setup}), with the derandomizer full. A refusal is counted in the
  // cycle after its port L1A. Two refusals must fall in different crossings,
  // so the write is placed at a crossing boundary.
  task automatic placed_refusals(input bit w1c, input logic [2:0] where);
    int t;
    int w;
    int count_before;
    int want_ovf;
    bit want_sticky;
    string what;
    what = $sformatf("%s with refusals counted in {completing, first, setup} %b",
                     w1c ? "W1C of OVERFLOW" : "L1_OVF write", where);

    // A refusal ahead, so that the count to clear is not zero, and the flag
    // cleared after it
    t = cur_xing() + 2;
    l1a_at[xing_cycle(t, $urandom_range(10))] = 1'b1;
    wait_until(xing_cycle(t + 1, 2));
    write_reg(REG_STICKY, 32'd1, 32'd1);
    count_before = ovf;
    check_reg(REG_OVF, 32'(count_before), {what, ": L1_OVF before"});
    check_reg(REG_STICKY, {28'd0, sticky_err, 1'b0}, {what, ": L1_STICKY before"});

    // Port L1As in cycles w - 2, w - 1 and w for a first access in cycle w
    t = cur_xing() + 2;
    w = xing_cycle(t + 1, 0) + int'(where[0]);
    for (int k = 0; k < 3; k++) if (where[k]) l1a_at[w-2+k] = 1'b1;
    if (w1c) access_at(w, 1'b1, REG_STICKY, 32'd1, 32'd1);
    else access_at(w, 1'b1, REG_OVF, 32'd0, '1);
    wait_cycles(3);
    l1a_at.delete();

    if (w1c) begin
      want_ovf = count_before + int'(where[0]) + int'(where[1]) + int'(where[2]);
      want_sticky = where[1] || where[2];
    end else begin
      want_ovf = int'(where[1]) + int'(where[2]);
      want_sticky = where != 3'b000;
    end
    if (ovf != want_ovf || sticky != want_sticky) begin
      error($sformatf("%s: model gives L1_OVF %0d and OVERFLOW %0b", what, ovf, sticky));
    end
    check_reg(REG_OVF, 32'(want_ovf), {what, ": L1_OVF"});
    check_reg(REG_STICKY, {28'd0, sticky_err, want_sticky}, {what, ": L1_STICKY"});
    timed_cases++;
  endtask

  // Upsets in the macro of record n, read by an L1A two crossings ahead
  task automatic upset_read(input logic [PM_W-1:0] bits0, input logic [PM_W-1:0] bits1,
                            input string what);
    int t;
    int n;
    int r;
    int window;
    window = 1 + $urandom_range(2);
    r = $urandom_range(window - 1);
    write_cfg(12 + $urandom_range(100), window, 7, 1'b1);
    t = cur_xing() + 3;
    n = t - cfg_latency + r;
    if (bits0 != '0) upset(n, 0, bits0);
    if (bits1 != '0) upset(n, 1, bits1);
    if (cur_xing() >= t) error("upset placed too late");
    l1a_at[xing_cycle(t, $urandom_range(10))] = 1'b1;
    settle(t, window);
    check_errors(what);
    write_reg(REG_STICKY, 32'h0000_0006, 32'h0000_000F);
    upsets_read++;
  endtask

  function automatic logic [PM_W-1:0] flip(input int col, input int b);
    logic [PM_W-1:0] m = '0;
    m[256*col+b] = 1'b1;
    return m;
  endfunction

  // Positions of one column of word w that carry record data
  function automatic int data_bits(input int w, input int c);
    int used = (w == 0) ? WORD0_W : WORD1_W;
    used -= DATA_W * c;
    return (used > DATA_W) ? DATA_W : used;
  endfunction

  initial begin
    logic [31:0] rdata;
    bit refused;
    void'($urandom(SEED));
    orbit = 200 + $urandom_range(3364);
    bc_load = $urandom_range(orbit - 1);
    trig_age = $urandom_range(orbit - 1);
    cfg_orbit_len = 12'(orbit);
    cfg_trig_age = 12'(trig_age);
    quiet = 1'b1;

    // The word sizes of the specification must match the fields packed
    if (WORD0_W != PAIR_W * PAIRS0 + INFO_W + ((USED_WORD == 0) ? NL : 0) + 3 ||
        WORD1_W != PAIR_W * (8 - PAIRS0) + ((USED_WORD == 1) ? NL : 0)) begin
      error("record word sizes do not match the packed fields");
    end

    // The beats of a record must come out the same from its words
    for (int n = 0; n < 20; n++) begin
      for (int k = 0; k < RB; k++) begin
        if (word_beat(record_word(n, 0), record_word(n, 1), k) !== record_beat(n, k)) begin
          error($sformatf("record layout gives beat %0d of crossing %0d wrong", k, n));
        end
      end
    end

    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);

    // RESET VALUES AND REFUSED WRITES
    check_reg(REG_CFG, 32'h0000_6164, "L1_CFG reset");
    check_reg(REG_STATUS, 32'h0000_0010, "L1_STATUS reset");
    check_reg(REG_INJ, 32'd0, "L1_INJ reset");
    check_reg(REG_CMD, 32'd0, "L1_CMD");
    check_errors("reset");
    write_cfg(0, 1, 6, 1'b0);
    write_cfg(1, 1, 6, 1'b0);
    write_cfg(3, 3, 6, 1'b0);
    write_cfg(10, 0, 6, 1'b0);
    write_cfg(10, 2, 0, 1'b0);
    write_cfg(2, 1, 7, 1'b1);
    write_cfg(127, 3, 1, 1'b1);
    reg_access(1'b1, REG_CFG, 32'h0000_0200, 32'h0000_0F00, rdata, refused);
    if (refused) error("masked L1_CFG write refused");
    check_reg(REG_CFG, 32'h0000_127F, "L1_CFG after a masked write");

    // L1As WHILE THE TIMING UNIT IS STOPPED
    l1a_burst_end = cycle + 100;
    wait_cycles(110);
    check_reg(REG_EVCNT, 32'd0, "L1_EVCNT after L1As with the timing unit stopped");
    check_reg(REG_STATUS, 32'h0000_0010, "L1_STATUS after L1As with the timing unit stopped");

    // L1As FROM THE FIRST BCR TO THE FIRST STROBE
    // Every port cycle up to the first cycle of crossing 0 carries an L1A,
    // so exactly one is taken, the one in crossing 0.
    run_start = cycle + 11;
    timing_on = 1'b1;
    l1a_burst_end = run_start;
    wait_cycles(15);
    check_reg(REG_EVCNT, 32'd1, "L1_EVCNT after L1As up to crossing 0");

    // FIRST CROSSINGS: unwritten records, busy until FILLED
    segment(3, 127, 7, 300, 1'b0, 1000, 0, 0, 0, 40);
    segment(1, 2, 3, 1000, 1'b1, 1000, 0, 0, 0, 100);
    wait_cycles(XING * 10);

    // WINDOW AND LATENCY AT BOTH ENDS
    for (int w = 1; w <= 3; w++) begin
      segment(w, w + 1, 7, 400, 1'b0, 900, 0, 0, 0, 60);
      segment(w, 127, 7, 400, 1'b0, 900, 0, 0, 0, 60);
      segment(w, $urandom_range(126 - w) + w + 1, $urandom_range(6) + 1, 1000, 1'b1, 1000, 0, 0, 0,
              40);
    end

    // READOUT RATE WITH ro_tready HIGH
    // An L1A in every crossing keeps the stream busy and the copies falling
    // inside events, and a sparse rate leaves the stream idle between events.
    measure = 1'b1;
    for (int w = 1; w <= 3; w++) begin
      segment(w, $urandom_range(126 - w) + w + 1, 7, 1000, 1'b1, 1000, 0, 0, 0, 200);
      segment(w, $urandom_range(126 - w) + w + 1, 7, 150, 1'b0, 1000, 0, 0, 0, 400);
    end
    measure = 1'b0;

    // FURTHER L1As IN ONE CROSSING
    // Cycles 0, 5 and 10 of one crossing give one event. Cycle 10 and the
    // next cycle 0 give two.
    begin
      int first;
      int t;
      first = evcnt;
      t = cur_xing() + 2;
      l1a_at[xing_cycle(t, 0)] = 1'b1;
      l1a_at[xing_cycle(t, 5)] = 1'b1;
      l1a_at[xing_cycle(t, 10)] = 1'b1;
      wait_cycles(4 * XING);
      check_reg(REG_EVCNT, 32'(first + 1), "L1_EVCNT after three L1As in one crossing");
      t = cur_xing() + 2;
      l1a_at[xing_cycle(t, 10)] = 1'b1;
      l1a_at[xing_cycle(t + 1, 0)] = 1'b1;
      wait_cycles(4 * XING);
      check_reg(REG_EVCNT, 32'(first + 3), "L1_EVCNT after L1As in two crossings");
      l1a_at.delete();
      drain(200000);
      check_status();
    end

    // L1_OVF WRITE AND W1C OF OVERFLOW AGAINST REFUSALS
    // The derandomizer is filled with the stream stopped, then refusals are
    // placed around each write, in every placement that one refusal per
    // crossing allows.
    ready_permille = 0;
    l1a_every = 1'b1;
    quiet = 1'b0;
    wait_cycles(10 * XING);
    quiet = 1'b1;
    l1a_every = 1'b0;
    wait_cycles(2 * XING);
    if (stored != 8) error($sformatf("%0d events stored before the L1_OVF cases", stored));
    for (int w1c = 0; w1c < 2; w1c++) begin
      for (int k = 0; k < 7; k++) placed_refusals(1'(w1c), 3'(k));
    end
    if (stored != 8) error($sformatf("%0d events stored after the L1_OVF cases", stored));
    ready_permille = 1000;
    drain(200000);
    check_status();

    // OVERFLOW, STALLS AND ECR
    segment(3, 50, 4, 1000, 1'b1, 300, 20, 400, 0, 200);
    reg_access(1'b1, REG_STICKY, 32'd1, 32'd1, rdata, refused);
    reg_access(1'b1, REG_OVF, 32'd0, 32'h0000_0001, rdata, refused);
    check_status();
    segment(2, 9, 2, 700, 1'b0, 500, 30, 1000, 20, 200);
    l1a_double = 1'b1;
    segment(1, 20, 7, 600, 1'b0, 800, 5, 100, 5, 150);
    l1a_double = 1'b0;
    segment(3, 4, 1, 1000, 1'b1, 0, 0, 0, 0, 12);

    // L1_INJ RULES
    // Every record read so far was clean, so nothing may have counted.
    check_errors("clean traffic");
    begin
      int t;
      write_cfg(20, 2, 7, 1'b1);
      write_reg(REG_INJ, inj_value(0, 0, 40, 40, 1'b1), '1);
      write_reg(REG_INJ, inj_value(1, 1, 3, 4, 1'b0), '1);
      write_reg(REG_INJ, inj_value(0, 1, 3, 4, 1'b0), '1);
      write_reg(REG_INJ, inj_value(1, 0, 200, 7, 1'b1), '1);
      check_reg(REG_INJ, inj_reg, "L1_INJ after refused and accepted writes");
      write_reg(REG_INJ, 32'h0000_3400, 32'h0000_FF00);
      check_reg(REG_INJ, inj_reg, "L1_INJ after a masked write");
      write_reg(REG_INJ, 32'h0000_0034, 32'h0000_00FF);
      check_reg(REG_INJ, inj_reg, "L1_INJ after a masked write of BIT2 equal to BIT");

      // pending flips block L1_INJ, and INJ with PAR flips one word twice
      write_reg(REG_INJ, inj_value(1, 0, 11, 0, 1'b0), '1);
      write_reg(REG_CMD, 32'd1, '1);
      read_reg(REG_STATUS);
      write_reg(REG_INJ, inj_value(0, 0, 12, 0, 1'b0), '1);
      write_reg(REG_CMD, 32'd2, '1);
      read_reg(REG_STATUS);
      write_reg(REG_INJ, inj_value(0, 0, 13, 0, 1'b0), '1);
      write_reg(REG_CMD, 32'd3, '1);
      read_reg(REG_STATUS);
      check_reg(REG_CMD, 32'd0, "L1_CMD with flips pending");
      fire(t);
      settle(t, 2);
      read_reg(REG_STATUS);
      drain(20000);
      check_errors("INJ and PAR of one word");
      write_reg(REG_STICKY, 32'h0000_000E, '1);
      check_errors("W1C of the error flags");
    end

    // SINGLE FLIPS AT EVERY BIT OF EVERY CODEWORD
    for (int k = 0; k < CODEWORDS; k++) begin
      for (int b = 0; b < 256; b++) begin
        inject((k == CODEWORDS - 1) ? 1 : 0, (k == 1 && COLS == 2) ? 1 : 0, b,
               $urandom_range(255), 1'b0, b % 16 == 5);
        if (b % 64 == 63) begin
          write_reg(REG_ECC_CNT, '0, 32'(1) << (8 * $urandom_range(3)));
          read_reg(REG_ECC_CNT);
        end
      end
    end
    quiet = 1'b1;
    drain(20000);
    check_status();

    // DOUBLE FLIPS
    // Pairs of data bits, data and Hamming bits, Hamming bits and P, data
    // and P, and two Hamming bits.
    for (int k = 0; k < CODEWORDS; k++) begin
      int w;
      int c;
      int span;
      int b1;
      int b2;
      w = (k == CODEWORDS - 1) ? 1 : 0;
      c = (k == 1 && COLS == 2) ? 1 : 0;
      span = data_bits(w, c);
      for (int i = 0; i < 100; i++) begin
        if (i < 52) begin
          b1 = $urandom_range(span - 1);
          b2 = (i < 4) ? (b1 + 1) % span : $urandom_range(span - 1);
          if (b2 == b1) b2 = (b1 + 1) % span;
        end else if (i < 76) begin
          b1 = $urandom_range(span - 1);
          b2 = DATA_W + $urandom_range(7);
        end else if (i < 84) begin
          b1 = DATA_W + i - 76;
          b2 = 255;
        end else if (i < 92) begin
          b1 = $urandom_range(span - 1);
          b2 = 255;
        end else begin
          b1 = DATA_W + $urandom_range(7);
          b2 = DATA_W + (b1 - DATA_W + 1 + $urandom_range(6)) % 8;
        end
        if ($urandom_range(1) == 1) inject(w, c, b1, b2, 1'b1, 1'b0);
        else inject(w, c, b2, b1, 1'b1, 1'b0);
      end
    end
    quiet = 1'b1;
    drain(20000);
    check_status();

    // PARITY FLIPS OF EVERY DATA COLUMN
    write_cfg(30, 3, 7, 1'b1);
    for (int k = 0; k < CODEWORDS; k++) begin
      for (int mode = 0; mode < 3; mode++) begin
        inject_parity((k == CODEWORDS - 1) ? 1 : 0, (k == 1 && COLS == 2) ? 1 : 0, mode);
      end
    end
    write_reg(REG_PAR_CNT, '0, 32'h0000_0000);
    check_errors("L1_PAR_CNT write without a strobe");
    write_reg(REG_PAR_CNT, '0, 32'h0000_0100);
    check_errors("L1_PAR_CNT write");
    write_reg(REG_ECC_CNT, '0, 32'h0000_0000);
    check_errors("L1_ECC_CNT write without a strobe");

    // FLIP ARMED WHILE A COPY READS
    // A command completing in cycle 2 misses the read of record 0 in that
    // cycle and flips record 1. One completing in cycle 1 flips record 0.
    for (int skip = 1; skip >= 0; skip--) begin
      int t;
      write_cfg(12, 3, 7, 1'b1);
      write_reg(REG_INJ, inj_value(0, 0, 100, 0, 1'b0), '1);
      fire(t);
      inj_pend = 1'b1;
      inj_arm = inj_reg;
      inj_skip = skip;
      cmd_unmodelled = 1'b1;
      access_at(xing_cycle(t + 1, skip), 1'b1, REG_CMD, 32'd1, '1);
      access_at(xing_cycle(t + 1, 2 + 2 * skip), 1'b0, REG_STATUS, '0, '0);
      read_reg(REG_STATUS);
      settle(t, 3);
      check_errors($sformatf("flip armed in cycle %0d of the copy", skip));
      if (ecc_addr[6:0] != 7'((t - 12 + skip) % 128)) begin
        error("flip armed in a copy took the wrong record");
      end
      write_reg(REG_STICKY, 32'h0000_000E, '1);
      timed_cases++;
    end

    // COUNTER WRITE AND W1C AGAINST THE COUNTING CYCLE
    // Offset 1 puts the setup cycle of the write on the counting cycle.
    write_reg(REG_ECC_CNT, '0, '1);
    for (int dbl = 0; dbl < 2; dbl++) begin
      string kind;
      logic [31:0] flag;
      kind = (dbl == 1) ? "uncorrectable" : "corrected";
      flag = (dbl == 1) ? 32'h4 : 32'h2;
      placed_error(REG_ECC_CNT, '0, -2, 1'(dbl), 1, 1'b1,
                   {"L1_ECC_CNT write a cycle before, ", kind});
      placed_error(REG_ECC_CNT, '0, -1, 1'(dbl), 1, 1'b1,
                   {"L1_ECC_CNT write completing in the counting cycle, ", kind});
      placed_error(REG_ECC_CNT, '0, 0, 1'(dbl), 1, 1'b1,
                   {"L1_ECC_CNT write first accessed in the counting cycle, ", kind});
      placed_error(REG_ECC_CNT, '0, 1, 1'(dbl), 0, 1'b1,
                   {"L1_ECC_CNT write set up in the counting cycle, ", kind});
      placed_error(REG_STICKY, flag, -1, 1'(dbl), 1, 1'b1,
                   {"W1C completing in the counting cycle, ", kind});
      placed_error(REG_STICKY, flag, 0, 1'(dbl), 1, 1'b1,
                   {"W1C first accessed in the counting cycle, ", kind});
      placed_error(REG_STICKY, flag, 1, 1'(dbl), 1, 1'b0,
                   {"W1C set up in the counting cycle, ", kind});
    end
    placed_pair(-1, 2, "L1_ECC_CNT write completing in the cycle of the first of two errors");
    placed_pair(0, 2, "L1_ECC_CNT write first accessed in the cycle of the first of two errors");
    placed_pair(1, 1, "L1_ECC_CNT write set up in the cycle of the first of two errors");
    placed_pair(2, 0, "L1_ECC_CNT write set up in the cycle of the second of two errors");

    // L1_PAR_CNT WRITE AND W1C OF PARITY AGAINST THE COUNTING CYCLE
    // With the stream idle and ro_tready high, beat 0 of a W = 1 event is
    // first offered in cycle 9 of crossing t + 1, its counting cycle, and
    // the first beat of word 1 follows it. PAR_PEND is read in the cycle of
    // the derandomizer write that takes the flip and in the cycle after.
    for (int w = 0; w < 2; w++) begin
      for (int w1c = 0; w1c < 2; w1c++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          int t;
          int c;
          int want_count;
          bit want_sticky;
          write_cfg(10, 1, 7, 1'b1);
          write_reg(REG_PAR_CNT, '0, '1);
          arm(inj_value(w, 0, 0, 0, 1'b0), 2'b10);
          fire(t);
          access_at(xing_cycle(t + 1, 4 + w), 1'b0, REG_STATUS, '0, '0);
          read_reg(REG_STATUS);
          c = xing_cycle(t + 1, 9 + ((w == 0) ? 0 : WORD1_BEAT));
          if (w1c == 1) access_at(c + offset, 1'b1, REG_STICKY, 32'h8, '1);
          else access_at(c + offset, 1'b1, REG_PAR_CNT, '0, '1);
          wait_cycles(20);
          drain(2000);
          if (last_par_cycle != c) error($sformatf("parity error counted in cycle %0d, not %0d",
                                                   last_par_cycle, c));
          want_count = (w1c == 0 && offset == 1) ? 0 : 1;
          want_sticky = w1c == 0 || offset <= 0;
          if (par_cnt != want_count || sticky_err[3] != want_sticky) begin
            error($sformatf("model gives L1_PAR_CNT %0d and PARITY %0b", par_cnt, sticky_err[3]));
          end
          check_errors($sformatf("%s at offset %0d from the counting cycle of word %0d",
                                 (w1c == 1) ? "W1C of PARITY" : "L1_PAR_CNT write", offset, w));
          write_reg(REG_STICKY, 32'h0000_0008, '1);
          timed_cases++;
        end
      end
    end

    // MACRO UPSETS READ BY A LATER L1A
    for (int k = 0; k < CODEWORDS; k++) begin
      int w;
      int c;
      w = (k == CODEWORDS - 1) ? 1 : 0;
      c = (k == 1 && COLS == 2) ? 1 : 0;
      upset_read((w == 0) ? flip(c, $urandom_range(255)) : '0,
                 (w == 1) ? flip(c, $urandom_range(255)) : '0, "single upset");
      upset_read((w == 0) ? flip(c, 3) | flip(c, 200) : '0,
                 (w == 1) ? flip(c, 17) | flip(c, 250) : '0, "double upset");
    end
    upset_read(flip(0, $urandom_range(255)), flip(0, 5) | flip(0, 6), "upsets in both words");
    if (COLS == 2) begin
      upset_read(flip(0, 7) | flip(1, 9), '0, "single upsets in both columns of word 0");
      upset_read(flip(0, 7) | flip(0, 90) | flip(1, 255), '0,
                 "double upset in column 0 and single in column 1");
      upset_read(flip(1, 100) | flip(1, 101) | flip(0, 12), '0,
                 "single upset in column 0 and double in column 1");
      upset_read('0, flip(1, 0) | flip(1, 77) | flip(1, 255), "upsets in word 1 column 1");
    end

    // MACRO UPSETS NEVER READ
    // The record is rewritten before any window reaches it.
    begin
      int n;
      n = cur_xing() - 6;
      upset(n, 0, flip(0, 1));
      upset(n, 1, flip(0, 2) | flip(0, 3));
      upsets_unread++;
      segment(1, 2, 7, 500, 1'b0, 1000, 0, 0, 0, 150);
      if (upset_rec.exists(2 * n)) error("unread upset was not overwritten");
    end

    // COUNTER SATURATION
    // Every record word written gets an upset, corrected in word 0 and
    // uncorrectable in word 1, until both counters have passed 65535.
    write_reg(REG_ECC_CNT, '0, '1);
    raw_corr = 0;
    raw_unc = 0;
    write_cfg(8, 3, 7, 1'b1);
    soak_from = cur_xing() + 1;
    soak_to = 32'h4000_0000;
    ready_permille = 1000;
    l1a_every = 1'b1;
    quiet = 1'b0;
    while (raw_corr < 65600 || raw_unc < 65600) traffic(50 * XING);
    quiet = 1'b1;
    l1a_every = 1'b0;
    soak_to = cur_xing();
    drain(20000);
    check_errors("saturated counters");
    if (ecc_cnt_word() != 32'hFFFF_FFFF) error("model did not saturate");
    write_reg(REG_ECC_CNT, '0, 32'h0100_0000);
    write_reg(REG_STICKY, 32'h0000_000E, '1);
    check_errors("cleared after saturation");
    wait_cycles(140 * XING);
    check_status();

    // RESET IN MID-READOUT
    // The first reset comes with both flips pending and every error register
    // set. After the second the first access arms a flip, and after the
    // third it reads L1_ECC_CNT.
    for (int r = 0; r < 3; r++) begin
      if (r == 0) begin
        int t;
        write_cfg(10, 1, 7, 1'b1);
        arm(inj_value(0, 0, 9, 0, 1'b0), 2'b11);
        fire(t);
        settle(t, 1);
        drain(2000);
        if (ecc_cnt_word() == 0 || par_cnt == 0 || sticky_err == 0) begin
          error("nothing set before reset");
        end
        check_errors("before reset");
      end
      ready_permille = 200;
      l1a_every = 1'b1;
      quiet = 1'b0;
      wait_cycles(XING * 20 + $urandom_range(30));
      if (r == 0) begin
        quiet = 1'b1;
        wait_cycles(2 * XING);
        arm(inj_value(1, 0, 30, 31, 1'b1), 2'b11);
        read_reg(REG_STATUS);
        if (!inj_pend || !par_pend || stored == 0) error("reset case not set up");
        wait_cycles($urandom_range(20));
      end
      @(negedge clk);
      #10;
      rst_n = 1'b0;
      quiet = 1'b1;
      reset_model();
      wait_cycles(3);
      @(negedge clk);
      #10;
      rst_n = 1'b1;
      first_after_reset = 1'b1;  // L1A in the first cycle, ignored
      if (r == 1) begin
        reg_access(1'b1, REG_INJ, inj_value(0, 0, 21, 0, 1'b0), '1, rdata, refused);
        if (refused) error("L1_INJ write after reset refused");
      end
      if (r == 2) check_reg(REG_ECC_CNT, 32'd0, "L1_ECC_CNT read after reset");
      reg_access(1'b1, REG_CFG, 32'h0000_3205, '1, rdata, refused);
      if (refused) error("L1_CFG write after reset refused");
      cfg_latency = 5;
      cfg_window = 2;
      cfg_thr = 3;
      check_reg(REG_CFG, 32'h0000_3205, "L1_CFG after reset");
      check_reg(REG_EVCNT, 32'd0, "L1_EVCNT after reset");
      check_reg(REG_STATUS, 32'h0000_0010, "L1_STATUS after reset");
      check_reg(REG_INJ, inj_reg, "L1_INJ after reset");
      check_errors("after reset");
      if (r == 1) write_reg(REG_CMD, 32'd1, '1);
      if (ro_tvalid) error("ro_tvalid after reset without an event");
      start_timing();
      segment(2, 5, 3, 500, 1'b0, 700, 10, 200, 0, 160);
      if (r == 1 && inj_pend) error("flip armed after reset was never taken");
    end

    finish();
  end

endmodule
