// ERROR PROTECTION REGISTERS
localparam logic [15:0] REG_L1_ECC_CNT = 16'h3014;
localparam logic [15:0] REG_L1_PAR_CNT = 16'h3018;
localparam logic [15:0] REG_L1_ECC_ADDR = 16'h301C;
localparam logic [15:0] REG_L1_INJ = 16'h3020;
localparam logic [15:0] REG_L1_CMD = 16'h3024;
localparam logic [31:0] L1_CMD_INJ = 32'h1;
localparam logic [31:0] L1_CMD_PAR = 32'h2;
localparam logic [31:0] IRQ_L1_ALL = 32'h0000_0780;
localparam int ECC_CNT_MAX = 65535;

// MACRO UPSETS
// Bits queued here are flipped in the pipeline macro model by tb_smp_top at the falling edge
// of the cycle and written to upset.log, which the readout model reads.
int upset_fd;
int upset_col[$];
int upset_addr[$];
int upset_bit[$];

function bit upset_take(input int col, output logic [7:0] addr, output logic [7:0] bit_pos);
  string dir;
  for (int i = 0; i < upset_col.size(); i++) begin
    if (upset_col[i] != col) continue;
    addr = 8'(upset_addr[i]);
    bit_pos = 8'(upset_bit[i]);
    upset_col.delete(i);
    upset_addr.delete(i);
    upset_bit.delete(i);
    if (upset_fd == 0) begin
      dir = "build/verif/run";
      void'($value$plusargs("logdir=%s", dir));
      upset_fd = $fopen({dir, "/upset.log"}, "w");
      if (upset_fd == 0) tb_error("cannot open upset.log");
    end
    $fwrite(upset_fd, "upset %0d %0d %0d %0d\n", sys_edge, addr, col, bit_pos);
    $fflush(upset_fd);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Crossing number counted from the first strobe after the reset, as the pipeline addresses it.
function longint l1_xing(longint cycle);
  return (cycle - timing_start - 1 - longint'(ttc_phase)) / CYC;
endfunction

function int ecc_cols(int word);
  return (nl > 64 && word == 0) ? 2 : 1;
endfunction

task upset(input longint crossing, input int word, input int col, input int bit_pos);
  upset_addr.push_back(2 * int'(crossing % 128) + word);
  upset_col.push_back(col);
  upset_bit.push_back(bit_pos);
endtask

// Waits for the rising edge that starts cycle cycle of crossing crossing.
task wait_xing_cycle(input longint crossing, input int cycle);
  while (l1_xing(sys_edge) < crossing || grid_cycle(sys_edge) != cycle) @(posedge vif.clk_sys);
endtask

// L1A sampled in cycle 1 of the crossing.
task fire_l1a(input longint crossing);
  wait_xing_cycle(crossing, 0);
  l1_force_edge = sys_edge + 1;
endtask

// REGISTER STEPS
task ecc_arm(input int bit_a, input int bit_b, input int col, input int word, input bit double_flip,
             input logic [31:0] command);
  reg_write(REG_L1_INJ, {13'h0, double_flip, 1'(word), 1'(col), 8'(bit_b), 8'(bit_a)});
  reg_write(REG_L1_CMD, command);
endtask

task ecc_wait_taken(input string where);
  logic [31:0] data;
  for (int i = 0; i < 200; i++) begin
    reg_read(REG_L1_STATUS, data);
    if (data[7:6] == 2'b00) return;
    wait_xings(1);
  end
  tb_error($sformatf("%s: armed flip not taken in 200 crossings", where));
endtask

// Register values are checked by the model. The irq pin is checked here against the read.
task ecc_flags(input string where);
  logic [31:0] data;
  reg_read(REG_L1_ECC_CNT, data);
  reg_read(REG_L1_PAR_CNT, data);
  reg_read(REG_L1_ECC_ADDR, data);
  reg_read(REG_L1_STICKY, data);
  reg_read(REG_IRQ_STATUS, data);
  if ((data & IRQ_L1_ALL) != 0 && !vif.irq) tb_error($sformatf("%s: irq low with IRQ_STATUS %08h", where, data));
endtask

task ecc_start();
  l1_setup(32);
  wait_xings(132);
  l1_wait_filled();
  reg_write(REG_IRQ_MASK, IRQ_L1_ALL | 32'h80);
  l1_expect(REG_L1_INJ, 32'h0, 32'hFFFF_FFFF, "L1_INJ reset value");
  ecc_flags("before any flip");
endtask

// INJECTED FLIPS
// Every column bit of every codeword once as a single flip, a set of double flips and parity
// flips of every column that holds data, each taken by the next copy of its word.
task test_l1_ecc_inj();
  logic [31:0] data;
  bit slverr;
  longint base;
  int pairs[10][2] = '{'{0, 1}, '{5, 200}, '{100, 246}, '{3, 247}, '{150, 254}, '{247, 248},
                       '{250, 255}, '{0, 255}, '{246, 253}, '{240, 241}};
  ecc_start();
  l1_config(24, 1, 7);
  l1_traffic(30000, 0, 0, 65536, 0);
  l1_quiet = 1'b0;

  for (int word = 0; word < 2; word++) begin
    for (int col = 0; col < ecc_cols(word); col++) begin
      log_point($sformatf("single flips word %0d column %0d", word, col));
      for (int b = 0; b < 256; b++) begin
        ecc_arm(b, 0, col, word, 1'b0, L1_CMD_INJ);
        ecc_wait_taken("single flip");
        reg_read(REG_L1_ECC_ADDR, data);
        if (b % 64 == 63) ecc_flags("single flips");
      end
    end
  end

  log_point("double flips");
  for (int word = 0; word < 2; word++)
    for (int col = 0; col < ecc_cols(word); col++)
      foreach (pairs[i]) begin
        ecc_arm(pairs[i][0], pairs[i][1], col, word, 1'b1, L1_CMD_INJ);
        ecc_wait_taken("double flip");
        reg_read(REG_L1_ECC_ADDR, data);
      end
  ecc_flags("double flips");

  log_point("parity flips");
  for (int word = 0; word < 2; word++)
    for (int col = 0; col < ecc_cols(word); col++)
      for (int k = 0; k < 3; k++) begin
        ecc_arm(k, 0, col, word, 1'b0, L1_CMD_PAR);
        ecc_wait_taken("parity flip");
      end
  wait_xings(4);
  ecc_flags("parity flips");

  // Commands completing in a sweep of cycles across a copy of window 3, so that some flips are
  // taken by a later record of the same window. The L1As are four crossings apart, so the
  // derandomizer never fills and no L1A is refused.
  log_point("flips armed during a copy");
  l1_quiet = 1'b1;
  l1_config(10, 3, 7);
  for (int k = 0; k < 24; k++) begin
    base = l1_xing(sys_edge) + 2;
    fire_l1a(base);
    wait_xing_cycle(base + 1, 0);
    repeat (k % 12) @(posedge vif.clk_sys);
    ecc_arm(7 + k, 0, 0, k % 2, 1'b0, L1_CMD_INJ);
    fire_l1a(base + 4);
    ecc_wait_taken("flip armed during a copy");
  end
  l1_config(24, 1, 7);
  l1_quiet = 1'b0;

  // both flips in one command, taken by one word
  log_point("single and parity flip in one command");
  ecc_arm(17, 0, 0, 0, 1'b0, L1_CMD_INJ | L1_CMD_PAR);
  ecc_wait_taken("single and parity flip");
  wait_xings(4);
  ecc_flags("single and parity flip");

  // refusals and re-arming with the trigger quiet, so the flip stays pending
  log_point("refusals");
  l1_quiet = 1'b1;
  wait_xings(3);
  ecc_arm(33, 0, 0, 1, 1'b0, L1_CMD_INJ);
  reg_write(REG_L1_CMD, L1_CMD_INJ);
  reg_read(REG_L1_STATUS, data);
  reg_write_status(REG_L1_INJ, 32'h0000_0005, 4'hF, slverr);
  if (!slverr) tb_error("L1_INJ write accepted while a flip is pending");
  reg_read(REG_L1_INJ, data);
  reg_read(REG_L1_CMD, data);
  l1_quiet = 1'b0;
  ecc_wait_taken("re-armed flip");
  reg_write_status(REG_L1_INJ, {13'h0, 1'b1, 2'b00, 8'd9, 8'd9}, 4'hF, slverr);
  reg_write_status(REG_L1_INJ, {13'h0, 1'b0, 2'b01, 8'd1, 8'd2}, 4'hF, slverr);
  reg_write_status(REG_L1_INJ, {13'h0, 1'b0, 2'b11, 8'd1, 8'd2}, 4'hF, slverr);
  reg_write_status(REG_L1_INJ, {13'h0, 1'b0, 2'b10, 8'd1, 8'd2}, 4'hF, slverr);
  reg_read(REG_L1_INJ, data);
  reg_write_status(REG_L1_INJ, 32'hFFFF_FFFF, 4'h3, slverr);
  reg_read(REG_L1_INJ, data);
  reg_write(REG_L1_INJ, 32'h0);

  // counter clears: no strobe keeps the counts, any strobe clears
  log_point("counter clears");
  l1_quiet = 1'b1;
  wait_xings(4);
  reg_write_status(REG_L1_ECC_CNT, 32'h0, 4'h0, slverr);
  reg_write_status(REG_L1_PAR_CNT, 32'h0, 4'h0, slverr);
  ecc_flags("writes without strobes");
  reg_write_status(REG_L1_ECC_CNT, 32'h0, 4'h4, slverr);
  reg_write_status(REG_L1_PAR_CNT, 32'h0, 4'h8, slverr);
  reg_write_status(REG_L1_STICKY, 32'h2, 4'hE, slverr);
  reg_write_status(REG_L1_STICKY, 32'h0, 4'hF, slverr);
  ecc_flags("after the clears");
  reg_write(REG_L1_STICKY, 32'hF);
  ecc_flags("after W1C");
  l1_drain(60);
  repeat (4) @(posedge vif.clk_sys);
  if (vif.irq) tb_error("irq high after every level-1 flag was cleared");
  log_check(1'b0);
endtask

// MACRO UPSETS
task test_l1_ecc_upset();
  logic [31:0] data;
  longint now_xing;
  longint base;
  // The dispatch names the upset test only, so the meeting case is selected by a plusarg.
  if ($test$plusargs("l1_meet")) begin
    test_l1_meet();
    return;
  end
  ecc_start();

  // Each crossing upsets the record written four crossings before and sends an L1A that reads
  // the record upset 26 crossings before, so each upset record is read once. Every fifth
  // record gets two flips in one codeword.
  log_point("upsets read by a later L1A");
  l1_traffic(0, 0, 0, 65536, 0);
  l1_config(30, 1, 7);
  now_xing = l1_xing(sys_edge) + 2;
  for (int k = 0; k < 60; k++) begin
    wait_xing_cycle(now_xing + longint'(k), 0);
    if (k < 34) begin
      upset(now_xing + longint'(k) - 4, k % 2, 0, (k * 37) % 256);
      if (k % 5 == 0) upset(now_xing + longint'(k) - 4, k % 2, 0, (k * 53 + 11) % 256);
    end
    l1_force_edge = sys_edge + 1;
  end
  wait_xings(40);
  ecc_flags("upsets read once");

  // Three flips in one codeword are decoded by the table of the code, which shows the bit
  // positions: the syndrome points at a bit that was not flipped.
  log_point("three upsets in one codeword");
  now_xing = l1_xing(sys_edge) + 2;
  for (int k = 0; k < 50; k++) begin
    wait_xing_cycle(now_xing + longint'(k), 0);
    if (k < 24) begin
      upset(now_xing + longint'(k) - 4, k % 2, 0, (k * 41 + 2) % 256);
      upset(now_xing + longint'(k) - 4, k % 2, 0, (k * 67 + 100) % 256);
      upset(now_xing + longint'(k) - 4, k % 2, 0, (k * 13 + 200) % 256);
    end
    l1_force_edge = sys_edge + 1;
  end
  wait_xings(30);
  ecc_flags("three upsets");

  // upsets in records that no L1A reads are overwritten unseen
  log_point("upsets not read");
  now_xing = l1_xing(sys_edge) + 2;
  for (int k = 0; k < 20; k++) begin
    wait_xing_cycle(now_xing + longint'(k), 0);
    upset(now_xing + longint'(k) - 4, k % 2, 0, (k * 29) % 256);
  end
  wait_xings(140);
  ecc_flags("upsets overwritten unread");

  // overlapping windows read an upset record three times
  log_point("overlapping windows");
  l1_config(10, 3, 7);
  for (int k = 0; k < 4; k++) begin
    base = l1_xing(sys_edge) + 2;
    wait_xing_cycle(base, 0);
    upset(base - 4, k % 2, 0, 60 + k);
    for (int t = 8; t <= 10; t++) fire_l1a(base - 4 + longint'(t));
    wait_xings(6);
  end
  wait_xings(20);
  ecc_flags("overlapping windows");

  // full derandomizer: refused L1As copy nothing and count nothing
  log_point("full derandomizer with upsets");
  l1_config(10, 2, 7);
  ready_hold_low = 1'b1;
  now_xing = l1_xing(sys_edge) + 2;
  for (int k = 0; k < 30; k++) begin
    wait_xing_cycle(now_xing + longint'(k), 0);
    upset(now_xing + longint'(k) - 3, 0, 0, (k * 13) % 256);
    upset(now_xing + longint'(k) - 3, 1, 0, (k * 17 + 3) % 256);
    l1_force_edge = sys_edge + 1;
  end
  l1_expect(REG_L1_STATUS, 32'h18, 32'h1F, "full with upsets");
  ecc_flags("full derandomizer");
  ready_hold_low = 1'b0;
  wait_xings(60);
  ecc_flags("after the release");

  // A counter clear and a W1C at a sweep of cycles around the counting cycle of a known error:
  // record 0 word 0 of the window is counted in cycle 5 of the crossing after the L1A.
  log_point("clears around the counting cycle");
  l1_config(10, 1, 7);
  for (int step = 0; step < 22; step++) begin
    base = l1_xing(sys_edge) + 2;
    wait_xing_cycle(base, 0);
    upset(base - 4, 0, 0, 90 + step);
    fire_l1a(base - 4 + 10);
    wait_xing_cycle(base - 4 + 11, 0);
    repeat (step % 11) @(posedge vif.clk_sys);
    if (step < 11) reg_write(REG_L1_ECC_CNT, 32'h0);
    else reg_write(REG_L1_STICKY, 32'h2);
    wait_xings(2);
    ecc_flags($sformatf("clear step %0d", step));
  end
  l1_drain(60);
  log_check(1'b0);
endtask

// SATURATION
// Every record gets one upset in each word as it is written, and an L1A in every crossing with
// window 3 reads them, so each stored event counts six codewords. The link clocks are stopped
// over the run as in the L1_OVF saturation test. With double upsets in word 1 the
// uncorrectable count rises at the same rate.
task test_l1_ecc_sat(input bit both);
  logic [31:0] data;
  longint x;
  bit ok;
  int reached;
  ecc_start();
  l1_config(10, 3, 7);
  l1_traffic(0, 0, 0, 65536, 0);
  log_check(1'b0);
  for (int l = 0; l < nl; l++) lk_stop[l] = 1'b1;
  log_point("upset every record");
  x = l1_xing(sys_edge) + 2;
  reached = 0;
  while (reached < 60) begin
    wait_xing_cycle(x, 0);
    upset(x - 3, 0, 0, int'(x * 7 % 256));
    upset(x - 3, 1, 0, int'(x * 11 % 256));
    if (both) upset(x - 3, 1, 0, int'((x * 11 + 100) % 256));
    l1_force_edge = sys_edge + 1;
    if (x % 1000 == 0 || reached > 0) begin
      reg_read(REG_L1_ECC_CNT, data);
      if (data[15:0] == 16'(ECC_CNT_MAX) && (!both || data[31:16] == 16'(ECC_CNT_MAX))) reached++;
    end
    x++;
  end
  reg_read(REG_L1_STICKY, data);
  reg_read(REG_IRQ_STATUS, data);
  reg_write(REG_L1_ECC_CNT, 32'h0);
  reg_read(REG_L1_ECC_CNT, data);
  for (int k = 0; k < 8; k++) begin
    wait_xing_cycle(x, 0);
    upset(x - 3, 0, 0, 5);
    l1_force_edge = sys_edge + 1;
    x++;
  end
  wait_xings(40);
  ecc_flags("after the clear at saturation");
  for (int l = 0; l < nl; l++) lk_stop[l] = 1'b0;
  wait_up(all_links(), 40, ok);
  if (!ok) tb_error("links not up after their clocks returned");
  l1_drain(80);
endtask

// SYSTEM RESET WITH A FLIP ARMED
// The flips are armed with the trigger quiet, so they are still pending at the reset. After
// the release an APB read and an L1A come in the first cycle, and the model checks that the
// flips are never applied and that every counter, flag and L1_ECC_ADDR reads zero.
task ecc_reset_round(input bit traffic, input string label);
  logic [31:0] data;
  log_point(label);
  log_check(1'b0);
  l1_save_setup();
  if (!traffic) begin
    l1_quiet = 1'b1;
    wait_xings(3);
  end
  ecc_arm(21, 0, 0, 0, 1'b0, L1_CMD_INJ | L1_CMD_PAR);
  reg_read(REG_L1_STATUS, data);
  @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 4);
  sys_reset_assert();
  wait_xings(3);
  sys_reset_release();
  l1_force_edge = sys_edge;
  reg_read(REG_L1_INJ, data);
  if (data != 0) tb_error($sformatf("%s: L1_INJ %08h after the reset", label, data));
  reg_read(REG_L1_STATUS, data);
  if (data[7:6] != 2'b00) tb_error($sformatf("%s: flip pending after the reset", label));
  ecc_flags({label, ", after the release"});
  l1_latency = 100;
  l1_window = 1;
  l1_threshold = 6;
  l1_quiet = 1'b1;
  l1_restart_timing();
  l1_restore_links();
  log_check(1'b1);
  l1_wait_filled();
  reg_write(REG_IRQ_MASK, IRQ_L1_ALL | 32'h80);
  l1_config(12, 2, 7);
  l1_quiet = 1'b0;
  wait_xings(30);
  ecc_flags({label, ", traffic after the reset"});
endtask

task test_l1_ecc_reset();
  logic [31:0] data;
  ecc_start();
  l1_config(12, 2, 7);
  l1_traffic(30000, 0, 0, 50000, 0);
  l1_quiet = 1'b0;

  // counts, flags and an address to clear
  ecc_arm(40, 0, 0, 1, 1'b0, L1_CMD_INJ);
  ecc_wait_taken("before the reset");
  ecc_arm(41, 42, 0, 0, 1'b1, L1_CMD_INJ | L1_CMD_PAR);
  ecc_wait_taken("before the reset");
  wait_xings(4);
  ecc_flags("before the reset");
  ecc_reset_round(1'b0, "system reset alone with flips armed");

  ecc_arm(43, 0, 0, 0, 1'b0, L1_CMD_INJ);
  ecc_wait_taken("before the second reset");
  l1_traffic(65536, 0, 0, 30000, 0);
  l1_quiet = 1'b0;
  wait_xings(5);
  ecc_reset_round(1'b1, "system reset in mid-traffic with flips armed");

  // the flip path works after the reset
  ecc_arm(44, 0, 0, 1, 1'b0, L1_CMD_INJ);
  ecc_wait_taken("after the resets");
  wait_xings(4);
  ecc_flags("after the resets");
  l1_drain(120);
  log_check(1'b0);
endtask

// COUNTER CLEARS AND W1C WRITES MEETING AN EVENT
// Each event is placed so that its counting cycle is the setup (-1), first access (0) or
// completing (1) cycle of a write to its counter or of a W1C of its L1_STICKY flag. The model
// checks the counts and flags read afterwards and irq in every cycle from pins.log.
localparam int L1_MEET_CORRECTED = 0;
localparam int L1_MEET_UNCORRECTABLE = 1;
localparam int L1_MEET_PARITY = 2;
localparam int L1_MEET_LATENCY = 10;

// First edge of a cycle of a crossing, in the numbering of l1_xing.
function longint l1_xing_edge(input longint crossing, input int cycle);
  return timing_start + 1 + longint'(ttc_phase) + CYC * crossing + longint'(cycle);
endfunction

// The L1A is driven from a process of its own, so that L1As in two consecutive cycles can
// go with a write that is being placed.
task l1_force_at(input longint cycle);
  fork
    begin
      automatic longint at = cycle;
      while (sys_edge < at) @(posedge vif.clk_sys);
      l1_force_edge = at;
    end
  join_none
endtask

task l1_meet_write(input longint count_edge, input int phase, input logic [15:0] addr, input logic [31:0] data);
  logic [31:0] rdata;
  bit slverr;
  apb_placed(count_edge + 1 - longint'(phase), 1'b1, addr, data, rdata, slverr);
endtask

task l1_meet_flags(input string where);
  logic [31:0] data;
  reg_read(REG_L1_OVF, data);
  reg_read(REG_L1_STICKY, data);
  ecc_flags(where);
endtask

function logic [31:0] l1_meet_flag(input int kind);
  return (kind == L1_MEET_CORRECTED) ? 32'h2 : (kind == L1_MEET_UNCORRECTABLE) ? 32'h4 : 32'h8;
endfunction

// Arms a flip of record word 0 and sends an L1A in cycle 1 of a crossing t. A codeword error
// is counted in cycle 5 of crossing t + 1, after the derandomizer write of cycle 4. With
// window 1 and nothing else to send, the header leaves in cycle 8 and record beat 0 in cycle
// 9, where its parity error is counted.
task l1_meet_ecc_event(input int kind, output longint count_edge);
  longint crossing;
  crossing = l1_xing(sys_edge) + 3;
  case (kind)
    L1_MEET_CORRECTED: ecc_arm(30, 0, 0, 0, 1'b0, L1_CMD_INJ);
    L1_MEET_UNCORRECTABLE: ecc_arm(31, 200, 0, 0, 1'b1, L1_CMD_INJ);
    default: ecc_arm(0, 0, 0, 0, 1'b0, L1_CMD_PAR);
  endcase
  fire_l1a(crossing);
  count_edge = l1_xing_edge(crossing + 1, (kind == L1_MEET_PARITY) ? 9 : 5);
endtask

task l1_meet_ecc_round(input int kind, input bit w1c, input int phase);
  longint count_edge;
  string label;
  label = $sformatf("%s %s, counted in phase %0d", (kind == L1_MEET_CORRECTED) ? "corrected" :
                    (kind == L1_MEET_UNCORRECTABLE) ? "uncorrectable" : "parity", w1c ? "W1C" : "clear", phase);
  log_point(label);

  // one event of the kind, so that the count is not zero and only its flag is set
  reg_write(REG_L1_STICKY, 32'hF);
  l1_meet_ecc_event(kind, count_edge);
  wait_xings(3);

  l1_meet_ecc_event(kind, count_edge);
  if (w1c) l1_meet_write(count_edge, phase, REG_L1_STICKY, l1_meet_flag(kind));
  else l1_meet_write(count_edge, phase, (kind == L1_MEET_PARITY) ? REG_L1_PAR_CNT : REG_L1_ECC_CNT, 32'h0);
  wait_xings(3);
  l1_meet_flags(label);
endtask

// A corrected error in word 0 and an uncorrectable one in word 1 of one record, counted in
// cycles 5 and 6, the first access and completing cycles of the write.
task l1_meet_ecc_both(input bit w1c);
  longint crossing;
  string label;
  label = $sformatf("corrected and uncorrectable, %s in both access cycles", w1c ? "W1C" : "clear");
  log_point(label);
  reg_write(REG_L1_STICKY, 32'hF);
  crossing = l1_xing(sys_edge) + 2;
  wait_xing_cycle(crossing, 0);
  upset(crossing - longint'(L1_MEET_LATENCY), 0, 0, 77);
  upset(crossing - longint'(L1_MEET_LATENCY), 1, 0, 12);
  upset(crossing - longint'(L1_MEET_LATENCY), 1, 0, 140);
  l1_force_edge = sys_edge + 1;
  if (w1c) l1_meet_write(l1_xing_edge(crossing + 1, 5), 0, REG_L1_STICKY, 32'h6);
  else l1_meet_write(l1_xing_edge(crossing + 1, 5), 0, REG_L1_ECC_CNT, 32'h0);
  wait_xings(3);
  l1_meet_flags(label);
endtask

// Refused L1As, with eight events held by ro_tready low. A refusal is counted in the cycle
// after its L1A.
task l1_meet_ovf_round(input bit w1c, input int phase);
  longint crossing;
  longint count_edge;
  string label;
  label = $sformatf("overflow %s, counted in phase %0d", w1c ? "W1C" : "clear", phase);
  log_point(label);
  reg_write(REG_L1_STICKY, 32'hF);
  crossing = l1_xing(sys_edge) + 2;
  l1_force_at(l1_xing_edge(crossing, 4));
  wait_xings(3);

  crossing = l1_xing(sys_edge) + 2;
  count_edge = l1_xing_edge(crossing, 4) + 1;
  l1_force_at(count_edge - 1);
  if (w1c) l1_meet_write(count_edge, phase, REG_L1_STICKY, 32'h1);
  else l1_meet_write(count_edge, phase, REG_L1_OVF, 32'h0);
  wait_xings(2);
  l1_meet_flags(label);
endtask

// L1As in cycle 10 of one crossing and cycle 0 of the next, counted in both access cycles.
task l1_meet_ovf_both(input bit w1c);
  longint crossing;
  longint count_edge;
  string label;
  label = $sformatf("overflow %s in both access cycles", w1c ? "W1C" : "clear");
  log_point(label);
  reg_write(REG_L1_STICKY, 32'hF);
  crossing = l1_xing(sys_edge) + 2;
  l1_force_at(l1_xing_edge(crossing, 4));
  wait_xings(3);

  crossing = l1_xing(sys_edge) + 2;
  count_edge = l1_xing_edge(crossing, 10) + 1;
  l1_force_at(count_edge - 1);
  l1_force_at(count_edge);
  if (w1c) l1_meet_write(count_edge, 0, REG_L1_STICKY, 32'h1);
  else l1_meet_write(count_edge, 0, REG_L1_OVF, 32'h0);
  wait_xings(2);
  l1_meet_flags(label);
endtask

task test_l1_meet();
  ecc_start();
  pins_start();
  l1_config(L1_MEET_LATENCY, 1, 7);
  l1_traffic(0, 0, 0, 65536, 0);
  l1_quiet = 1'b1;
  wait_xings(4);

  for (int kind = L1_MEET_CORRECTED; kind <= L1_MEET_PARITY; kind++)
    for (int w1c = 0; w1c < 2; w1c++)
      for (int phase = -1; phase <= 1; phase++) l1_meet_ecc_round(kind, 1'(w1c), phase);
  l1_meet_ecc_both(1'b0);
  l1_meet_ecc_both(1'b1);

  // eight events held, so that every later L1A is refused
  log_point("derandomizer held full");
  ready_hold_low = 1'b1;
  for (int k = 0; k < 8; k++) fire_l1a(l1_xing(sys_edge) + 1);
  wait_xings(3);
  l1_expect(REG_L1_STATUS, 32'h08, 32'h0F, "eight events held");
  for (int w1c = 0; w1c < 2; w1c++)
    for (int phase = -1; phase <= 1; phase++) l1_meet_ovf_round(1'(w1c), phase);
  l1_meet_ovf_both(1'b0);
  l1_meet_ovf_both(1'b1);

  log_point("release");
  l1_drain(30);
  reg_write(REG_L1_STICKY, 32'hF);
  l1_meet_flags("after the release");
  repeat (4) @(posedge vif.clk_sys);
  if (vif.irq) tb_error("irq high after every level-1 flag was cleared");
  log_check(1'b0);
endtask
