// SYSTEM RESET WITH EVERY LINK UP
// The status of a link crosses again after rst_sys_n, and the two cycles in which RESET reads 1
// for that reason set no flag. A link held in lnk_rst_n is seen in reset from the third cycle,
// so its LINK_DOWN must read 1 in a read sampled at this edge after the release or later, which
// leaves one cycle for the flag register.
localparam longint SYSRESET_HELD_SAMPLE = 5;
localparam int SYSRESET_CYCLES = 6;  // rst_sys_n low
localparam int SYSRESET_BURST = 5;  // code error words, short enough to keep frame lock

bit sysreset_irq_watch;  // irq must stay low
longint sysreset_irq_edge;  // first edge with irq high while watched
int sysreset_irq_cycles;
bit sysreset_map_watch;  // every TX frame must use exactly sysreset_map_want
linkset_t sysreset_map_want;
int sysreset_map_seen;  // TX frames logged so far
int sysreset_map_frames;  // TX frames checked
int sysreset_map_errors;
int sysreset_reads;

task sysreset_monitors();
  fork
    forever begin
      @(negedge vif.clk_sys);
      if (sysreset_irq_watch) begin
        sysreset_irq_cycles++;
        if (vif.irq && sysreset_irq_edge < 0) sysreset_irq_edge = sys_edge;
      end
    end
    forever begin
      @(posedge vif.clk_sys);
      if (tx_frames == sysreset_map_seen) continue;
      sysreset_map_seen = tx_frames;
      if (!sysreset_map_watch) continue;
      sysreset_map_frames++;
      for (int l = 0; l < nl; l++) begin
        if (tx_last_map[l] == sysreset_map_want[l]) continue;
        sysreset_map_errors++;
        if (sysreset_map_errors <= 10)
          tb_error($sformatf("frame at edge %0d: link %0d %s", tx_last_edge, l,
                             tx_last_map[l] ? "used, expected out" : "not used"));
      end
    end
  join_none
endtask

// Arms the irq watch from the next falling edge.
task sysreset_watch_irq(input bit on);
  sysreset_irq_watch = on;
  if (on) sysreset_irq_edge = -1;
endtask

// A read started on an edge, which it samples two edges later.
task sysreset_read(input logic [15:0] addr, output logic [31:0] data, output longint sample);
  if (now_fs() != sys_edge_fs(sys_edge)) @(posedge vif.clk_sys);
  sample = sys_edge + 2;
  reg_read(addr, data);
  sysreset_reads++;
endtask

task sysreset_burst(input linkset_t links, input int words);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    lk_burst_len[l] = words;
    lk_burst_fs[l] = now_fs();
  end
endtask

task sysreset_expect_counts(input linkset_t links, input string where);
  int code;
  int frame;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    read_counts(l, code, frame);
    if (code != ((lk_cnt_code[l] > 255) ? 255 : lk_cnt_code[l]) ||
        frame != ((lk_cnt_fault[l] > 255) ? 255 : lk_cnt_fault[l]))
      tb_error($sformatf("%s: link %0d counts %0d code and %0d frame errors, the sender made %0d and %0d", where, l,
                         code, frame, lk_cnt_code[l], lk_cnt_fault[l]));
  end
endtask

// IRQ_STATUS, LINK_FLAGGED, LNK_STICKY and LNK_COUNT from the first cycle after the release. Bit 5
// of IRQ_STATUS, the LINK_FLAGGED bit and LINK_DOWN of a held link may still read 0 in a sample
// before SYSRESET_HELD_SAMPLE.
task sysreset_first_reads(input longint release_edge, input linkset_t held, input linkset_t counted);
  logic [31:0] data;
  logic [31:0] want;
  logic [31:0] open;
  longint sample;
  bit settled;
  int words;
  words = (nl + 31) / 32;

  sysreset_read(REG_IRQ_STATUS, data, sample);
  if (sample != release_edge + 2) tb_error($sformatf("first IRQ_STATUS read sampled at edge %0d", sample));
  settled = sample >= release_edge + SYSRESET_HELD_SAMPLE;
  want = (held != 0 && settled) ? 32'h20 : 32'h0;
  open = (held != 0 && !settled) ? 32'h20 : 32'h0;
  if ((data & ~open) != want)
    tb_error($sformatf("IRQ_STATUS %08h sampled %0d edges after the release, expected %08h", data,
                       sample - release_edge, want));
  $display("sysreset: IRQ_STATUS %08h sampled %0d edges after the release", data, sample - release_edge);

  reg_write(REG_IRQ_MASK, 32'hFFFF);

  for (int w = 0; w < words; w++) begin
    sysreset_read(REG_LINK_FLAGGED + 16'(4 * w), data, sample);
    settled = sample >= release_edge + SYSRESET_HELD_SAMPLE;
    want = '0;
    for (int b = 0; b < 32; b++) if (32 * w + b < nl) want[b] = held[32*w+b];
    if (settled ? data != want : (data & ~want) != 0)
      tb_error($sformatf("LINK_FLAGGED[%0d] %08h sampled %0d edges after the release, expected %08h", w, data,
                         sample - release_edge, want));
  end

  for (int l = 0; l < nl; l++) begin
    sysreset_read(lnk_addr(l, LNK_STICKY), data, sample);
    settled = sample >= release_edge + SYSRESET_HELD_SAMPLE;
    want = held[l] ? 32'h8 : 32'h0;
    if (settled ? data != want : (data & ~want) != 0)
      tb_error($sformatf("link %0d LNK_STICKY %04b sampled %0d edges after the release, expected %04b", l, data[3:0],
                         sample - release_edge, want[3:0]));
  end

  for (int l = 0; l < nl; l++) begin
    if (held[l]) begin
      sysreset_read(lnk_addr(l, LNK_STATUS), data, sample);
      if (!data[ST_RESET] || data[ST_UP])
        tb_error($sformatf("held link %0d reads LNK_STATUS %03h after the release", l, data[8:0]));
    end
    if (counted[l]) begin
      sysreset_read(lnk_addr(l, LNK_COUNT), data, sample);
      if (data != 0) tb_error($sformatf("link %0d LNK_COUNT %08h after the system reset", l, data));
    end
  end

  sysreset_read(REG_IRQ_STATUS, data, sample);
  want = (held != 0) ? 32'h20 : 32'h0;
  if (data != want) tb_error($sformatf("IRQ_STATUS %08h after the first reads, expected %08h", data, want));
endtask

// The registers that the auto-realign pulses use are written back before the first BCR after the
// release. WR_DELAY and RD_OFFSET keep their reset values, which the phases make the calibrated ones.
task sysreset_restore(input int orbit, input int phase_adj, input int age);
  reg_write(REG_TIM_CFG, 32'(phase_adj));
  set_global(orbit, 0, age);
  for (int l = 0; l < nl; l++) begin
    cfg_mask[l] = 1'b0;
    cfg_auto[l] = 1'b1;
    cfg_bofs[l] = age;
    lnk_cfg_apply(l);
  end
endtask

task sysreset_round(input string name, input linkset_t held, input linkset_t counted, input int orbit,
                    input int phase_adj, input int age);
  logic [31:0] data;
  linkset_t up;
  linkset_t others;
  longint release_edge;
  longint bcr_seen;
  int grid;
  bit ok;
  others = all_links() & ~held;
  sysreset_irq_cycles = 0;
  sysreset_map_frames = 0;
  log_point($sformatf("system reset, %s", name));

  // every link up and used
  sysreset_map_want = all_links();
  sysreset_map_watch = 1'b1;
  log_check(1'b1);
  wait_xings(4);
  read_linkset(REG_LINK_UP, up);
  if (up != all_links()) tb_error($sformatf("%s: LINK_UP %026h before the reset", name, up));

  // counts before a snapshot and after it, with the frames of the bursts dropped
  sysreset_map_watch = 1'b0;
  clear_counts(counted);
  sysreset_burst(counted, SYSRESET_BURST);
  wait_xings(3);
  sysreset_expect_counts(counted, $sformatf("%s, before the reset", name));
  sysreset_burst(counted, SYSRESET_BURST);
  wait_xings(3);

  // no flag left
  for (int l = 0; l < nl; l++) reg_write(lnk_addr(l, LNK_STICKY), 32'hF);
  reg_write(REG_STICKY, 32'hF);
  reg_read(REG_IRQ_STATUS, data);
  if (data != 0) tb_error($sformatf("%s: IRQ_STATUS %08h after every flag was cleared", name, data));
  reg_write(REG_IRQ_MASK, 32'hFFFF);
  sysreset_watch_irq(1'b1);
  wait_xings(2);
  grid = int'(tx_last_edge % CYC);

  // links held in reset from two crossings before the system reset
  if (held != 0) begin
    sysreset_watch_irq(1'b0);
    for (int l = 0; l < nl; l++) begin
      if (!held[l]) continue;
      log_dc(l, 1'b1);
      lk_hold_reset[l] = 1'b1;
    end
    wait_xings(2);
  end

  // rst_sys_n in mid-traffic, after a BCR. The TTC sends no BCR until the registers are back.
  bcr_seen = ttc_last_bcr;
  while (ttc_last_bcr == bcr_seen) @(posedge vif.clk_sys);
  wait_xings(3);
  wait_cycle(4);
  log_check(1'b0);
  ttc_bcr_enable = 1'b0;
  wait_until_fs(now_fs() + T_SYS_FS / 2);
  sys_reset_assert();
  repeat (SYSRESET_CYCLES) @(posedge vif.clk_sys);
  sys_reset_release();
  release_edge = sys_edge;
  sysreset_watch_irq(held == 0);
  sysreset_first_reads(release_edge, held, counted);
  if (held != 0 && !vif.irq) tb_error($sformatf("%s: irq low with LINK_DOWN of the held links unmasked", name));

  // the first BCR starts the timing unit and auto-realign brings the links back
  sysreset_restore(orbit, phase_adj, age);
  ttc_bcr_enable = 1'b1;
  for (int i = 0; i < 2 * orbit + 4 && timing_start < 0; i++) wait_xings(1);
  if (timing_start < 0) tb_error($sformatf("%s: no BCR after the system reset", name));
  wait_up(others, 40, ok);
  if (!ok) tb_error($sformatf("%s: links not up again by auto-realign", name));
  wait_xings(3);
  if (int'(tx_last_edge % CYC) != grid)
    tb_error($sformatf("%s: output frames moved from cycle %0d to %0d", name, grid, tx_last_edge % CYC));
  sysreset_map_want = others;
  sysreset_map_watch = 1'b1;
  run_checked(12);

  // held links released, back by auto-realign
  if (held != 0) begin
    for (int l = 0; l < nl; l++) if (held[l]) lk_hold_reset[l] = 1'b0;
    sysreset_map_watch = 1'b0;
    wait_up(all_links(), 40, ok);
    if (!ok) tb_error($sformatf("%s: held links not up again after their reset", name));
    wait_xings(3);
    for (int l = 0; l < nl; l++) if (held[l]) log_dc(l, 1'b0);
    for (int l = 0; l < nl; l++) if (held[l]) expect_flags(l, 4'b1000, 4'b1111, $sformatf("%s, held link", name));
    for (int l = 0; l < nl; l++) if (held[l]) reg_write(lnk_addr(l, LNK_STICKY), 32'hF);
    repeat (3) @(posedge vif.clk_sys);
    if (vif.irq) tb_error($sformatf("%s: irq high after the flags of the held links were cleared", name));
    sysreset_watch_irq(1'b1);
    sysreset_map_want = all_links();
    sysreset_map_watch = 1'b1;
  end
  run_checked(20);

  // no flag, and the counts since the clear before the reset
  reg_read(REG_IRQ_STATUS, data);
  if (data != 0) tb_error($sformatf("%s: IRQ_STATUS %08h after realignment", name, data));
  if (sysreset_irq_edge >= 0) tb_error($sformatf("%s: irq high at edge %0d", name, sysreset_irq_edge));
  $display("sysreset: %s, irq low in %0d watched cycles, the used-link map of %0d frames checked", name,
           sysreset_irq_cycles, sysreset_map_frames);
  sysreset_expect_counts(counted, $sformatf("%s, after the reset", name));
  sysreset_watch_irq(1'b0);
  sysreset_map_watch = 1'b0;
endtask

task test_sysreset_flags();
  int age;
  int orbit;
  int phase_adj;
  linkset_t held;
  linkset_t counted;
  orbit = 32;
  phase_adj = tb_rand(11);
  l1_quiet = 1'b1;
  sysreset_monitors();

  // Phases inside the word period whose calibrated WR_DELAY is 4, the reset value. Auto-realign
  // requests its pulses as soon as the links are locked after the release, before WR_DELAY can
  // be written, so those pulses must find the calibrated value already there.
  for (int l = 0; l < nl; l++) lk_phase[l] = UI_PER_WORD * ((l < num_barrel) ? 6 : 4) + 1 + tb_rand(UI_PER_WORD - 1);
  bring_up(orbit, 0, phase_adj, 0, 1'b1);
  align_min_latency(age);
  for (int l = 0; l < nl; l++) begin
    if (cfg_delay[l] != 4 || cfg_offset[l] != 5 || cfg_bofs[l] != age)
      tb_error($sformatf("link %0d phase %0d calibrated to WR_DELAY %0d, RD_OFFSET %0d, BCID_OFS %0d", l, lk_phase[l],
                         cfg_delay[l], cfg_offset[l], cfg_bofs[l]));
  end

  counted = single(1) | single(num_barrel - 2) | single(num_barrel + 1) | single(nl - 3);
  held = single(num_barrel / 2) | single(num_barrel + num_endcap / 2);
  sysreset_round("no link held", '0, counted, orbit, phase_adj, age);
  sysreset_round($sformatf("links %0d and %0d held in reset", num_barrel / 2, num_barrel + num_endcap / 2), held,
                 counted, orbit, phase_adj, age);
  $display("sysreset: %0d register reads around the releases, %0d used-link map errors", sysreset_reads,
           sysreset_map_errors);
endtask

// LNK_COUNT ACROSS A LINK RESET
// The reset of a link is asserted at a falling edge of its clock, and one LNK_COUNT read is
// placed per case so that the sweep samples every edge from HOLD_FIRST to HOLD_LAST around the
// first clk_sys edge after the assertion.
localparam int HOLD_FIRST = -4;
localparam int HOLD_LAST = 5;
localparam int HOLD_RESET_EDGES = 24;  // link cycles in reset, longer than the sweep

int hold_cases;
int hold_reads;

function logic [15:0] hold_expected(int link);
  return {8'((lk_cnt_fault[link] > 255) ? 255 : lk_cnt_fault[link]),
          8'((lk_cnt_code[link] > 255) ? 255 : lk_cnt_code[link])};
endfunction

task hold_read(input int link, input logic [15:0] want, input string where);
  logic [31:0] data;
  reg_read(lnk_addr(link, LNK_COUNT), data);
  hold_reads++;
  if (data != 32'(want))
    tb_error($sformatf("%s: link %0d LNK_COUNT %04h, its last snapshot was %04h", where, link, data, want));
endtask

task hold_case(input int link, input int offset, input int index);
  logic [31:0] data;
  logic [15:0] held;
  logic [15:0] since;
  longint reset_fs;
  longint seen_edge;
  int code;
  int frame;
  bit slverr;
  bit ok;
  log_point($sformatf("link %0d reset, LNK_COUNT sampled %0d edges from the first edge after it", link, offset));

  // a snapshot with both counts nonzero, then more events so that the counters run ahead
  clear_counts(single(link));
  wait_xings(1);
  sysreset_burst(single(link), 2 + index % 5);
  wait_xings(3);
  held = hold_expected(link);
  read_counts(link, code, frame);
  if ({8'(frame), 8'(code)} != held)
    tb_error($sformatf("link %0d counts %0d code and %0d frame errors, the sender made %0d and %0d", link, code,
                       frame, lk_cnt_code[link], lk_cnt_fault[link]));
  if (code == 0 || frame == 0) tb_error($sformatf("link %0d snapshot %04h has a count of zero", link, held));
  sysreset_burst(single(link), 3);
  wait_xings(3);

  // The request is raised a quarter word before a falling edge of the link clock, which asserts
  // the reset. An edge of clk_sys on that instant would make the first edge after it unclear.
  reset_fs = rs_link_edge_fs(link, now_fs() + 4 * XING_FS, 0) + HALF_WORD_FS;
  while (sys_edge_fs(edge_at(reset_fs)) == reset_fs) reset_fs += WORD_FS;
  seen_edge = edge_at(reset_fs);
  log_dc(link, 1'b1);
  fork
    begin
      wait_until_fs(reset_fs - WORD_FS / 4);
      lk_rst_edges[link] = HOLD_RESET_EDGES;
      lk_rst_req[link]++;
      wait_until_fs(reset_fs + 1000);
      if (!lk_in_reset[link]) tb_error($sformatf("link %0d reset not asserted at %0d fs", link, reset_fs));
      lk_cnt_code[link] = 0;
      lk_cnt_bad[link] = 0;
      lk_cnt_fault[link] = 0;
    end
  join_none
  apb_placed(seen_edge + longint'(offset), 1'b0, lnk_addr(link, LNK_COUNT), 32'h0, data, slverr);
  hold_reads++;
  $display("hold: link %0d (%s) sampled at edge %0d, %0d from the first edge after the reset: %04h, snapshot %04h",
           link, link_kind(link), seen_edge + longint'(offset), offset, data[15:0], held);
  if (data != 32'(held))
    tb_error($sformatf("link %0d LNK_COUNT %04h sampled %0d edges from the first edge after its reset, snapshot %04h",
                       link, data, offset, held));

  // after the release, and with new events counted after it
  while (sys_edge_fs(sys_edge) < reset_fs + WORD_FS) @(posedge vif.clk_sys);
  while (lk_in_reset[link]) @(posedge vif.clk_sys);
  hold_read(link, held, "first read after the link reset");
  wait_up(single(link), 40, ok);
  if (!ok) tb_error($sformatf("link %0d not up again after its reset", link));
  sysreset_burst(single(link), 4 + index % 3);
  wait_xings(3);
  since = hold_expected(link);
  if (since == 0) tb_error($sformatf("link %0d: no event after its reset", link));
  hold_read(link, held, "events counted after the link reset");
  read_counts(link, code, frame);
  if ({8'(frame), 8'(code)} != since)
    tb_error($sformatf("link %0d counts %0d code and %0d frame errors since its reset, the sender made %0d and %0d",
                       link, code, frame, lk_cnt_code[link], lk_cnt_fault[link]));
  wait_xings(2);
  log_dc(link, 1'b0);
  clear_flags(single(link));
  hold_cases++;
endtask

task test_count_hold();
  int age;
  int index;
  l1_quiet = 1'b1;
  random_phases(1'b0);
  bring_up(32, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  wait_xings(4);
  index = 0;
  for (int offset = HOLD_FIRST; offset <= HOLD_LAST; offset++) begin
    hold_case(pos_mod(3 + 5 * index, num_barrel), offset, index);
    hold_case(num_barrel + pos_mod(7 + 11 * index, num_endcap), offset, index);
    index++;
  end
  wait_xings(4);
  log_check(1'b0);
  $display("hold: %0d link resets, %0d LNK_COUNT reads of a held snapshot", hold_cases, hold_reads);
endtask
