// COMMON STEPS

int phase_cal[MAX_LINKS];  // link phase at calibration
int ovl_shadow[1024];  // overlap table as written

function int max_age(linkset_t links);
  int age;
  age = 0;
  for (int l = 0; l < nl; l++) if (links[l] && cal_age_min[l] > age) age = cal_age_min[l];
  return age;
endfunction

task program_overlap(input bit random_table);
  int entries;
  entries = 2 * (num_barrel + 2 * num_endcap);
  for (int e = 0; e < entries; e++) begin
    ovl_shadow[e] = random_table ? (tb_rand(2) << 16) | (tb_rand(4) << 8) | tb_rand(4) : 0;
    reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  end
  program_isolation(random_table);
endtask

// Reset, registers, TTC and lock. Phases are taken from lk_phase.
task bring_up(input int orbit, input int bc_load, input int phase_adj, input int label_max,
              input bit random_table);
  logic [31:0] data;
  orbit_len = orbit;
  for (int l = 0; l < nl; l++) begin
    lk_phase_next[l] = lk_phase[l];
    phase_cal[l] = lk_phase[l];
    lk_label[l] = tb_rand(label_max + 1);
    log_phase(l);
  end
  sys_reset_assert();
  repeat (10) @(posedge vif.clk_sys);
  for (int l = 0; l < nl; l++) begin
    lk_hold_reset[l] = 1'b0;
    wait_until_fs(now_fs() + longint'(tb_rand(400)) * 1000);
  end
  repeat (4) @(posedge vif.clk_sys);
  sys_reset_release();

  reg_read(REG_ID, data);
  if (data != 32'h534D_0102) tb_error($sformatf("ID reads %08h", data));
  reg_read(REG_BUILD, data);
  reg_read(REG_BUILD2, data);
  if (longint'(data[20:16]) != tx_start) tb_error($sformatf("BUILD2.TX_START is %0d", data[20:16]));
  reg_write(REG_TIM_CFG, 32'(phase_adj));
  ttc_phase = phase_adj;
  set_global(orbit, bc_load, 0);
  for (int l = 0; l < nl; l++) begin
    cfg_mask[l] = 1'b0;
    cfg_auto[l] = 1'b0;
    cfg_delay[l] = 4;
    cfg_offset[l] = 5;
    cfg_bofs[l] = 0;
    lnk_cfg_apply(l);
  end
  program_overlap(random_table);

  // both chips of the ring see their first BCR in one cycle
  if (ring_chip >= 0) ring_meet();
  ttc_enable = 1'b1;
  for (int i = 0; i < 2 * orbit + 4 && timing_start < 0; i++) wait_xings(1);
  if (timing_start < 0) tb_error("no BCR after enabling the TTC");
  wait_xings(2);
  reg_read(REG_TIM_STATUS, data);
  if (!data[0]) tb_error("TIM_STATUS.RUN clear after the first BCR");
  wait_xings(4);
endtask

task check_cal_done(input linkset_t links, input string step);
  for (int l = 0; l < nl; l++) begin
    if (links[l] && cal_result[l] != CAL_DONE)
      tb_error($sformatf("%s: link %0d ends with '%s'", step, l, cal_result_name(cal_result[l])));
  end
endtask

// Calibration places the arming end-of-frame word at window position 3.
task check_arm_position(input linkset_t links);
  int position;
  for (int l = 0; l < nl; l++) begin
    if (!links[l] || pos_mod(lk_phase[l], UI_PER_WORD) == 0) continue;
    position = predict_arm_position(l, cfg_delay[l]);
    if (position != 3)
      tb_error($sformatf("link %0d phase %0d: WR_DELAY %0d leaves the arming word at position %0d",
                         l, lk_phase[l], cfg_delay[l], position));
  end
endtask

// Moves every sender so that all links have the same minimum-latency age.
task equalize_ages(input linkset_t links, output int age);
  age = max_age(links);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    lk_label[l] += age - cal_age_min[l];
    cal_age_min[l] = age;
    cfg_bofs[l] = age;
  end
endtask

task go_operational(input linkset_t links, input int trig_age, input linkset_t masked);
  bit ok;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    cfg_mask[l] = masked[l];
    cfg_auto[l] = 1'b1;
    lnk_cfg_apply(l);
  end
  set_trig_age(trig_age);
  align_links(all_links());
  wait_up(links, 40, ok);
  if (!ok) tb_error("links not up after alignment");
  wait_xings(2);
  clear_flags(all_links());
endtask

// Calibration at minimum latency with equal ages, used by most tests.
task align_min_latency(output int age);
  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  check_arm_position(all_links());
  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  equalize_ages(all_links(), age);
  cal_report(all_links());
  go_operational(all_links(), age, '0);
endtask

// Frames of the last checked crossings are still in flight when the window closes.
task run_checked(input int xings);
  log_check(1'b1);
  wait_xings(xings);
  log_check(1'b0);
  wait_xings(3);
endtask

task expect_flags(input int link, input logic [3:0] want, input logic [3:0] care,
                  input string where);
  logic [3:0] flags;
  read_sticky(link, flags);
  if ((flags & care) != (want & care))
    tb_error($sformatf("%s: link %0d LNK_STICKY %04b, expected %04b on bits %04b", where, link, flags,
                       want, care));
endtask

task phy_reset(input int link, input int phase, input int stop_ns, input int idle_words);
  lk_phase_next[link] = phase;
  lk_phy_stop_fs[link] = longint'(stop_ns) * 1_000_000;
  lk_phy_idle_words[link] = idle_words;
  lk_phy_req[link]++;
endtask

task random_phases(input bit avoid_edge);
  for (int l = 0; l < nl; l++) begin
    lk_phase[l] = tb_rand(UI_PER_XING);
    if (avoid_edge && pos_mod(lk_phase[l], UI_PER_WORD) == 0) lk_phase[l] += 1 + tb_rand(19);
    lk_phase[l] = pos_mod(lk_phase[l], UI_PER_XING);
  end
endtask

// END TO END
task test_e2e(input int xings, input int mode, input bit target);
  int age;
  logic [31:0] data;
  logic [31:0] status;
  bit slverr;
  int code;
  int frame;
  random_phases(1'b0);
  bring_up(40, tb_rand(4), tb_rand(11), target ? 2 : 0, 1'b1);

  // register rules, checked by the model against its own register map
  reg_write_status(REG_ORBIT_LEN, 32'd15, 4'hF, slverr);
  reg_write_status(REG_BC_LOAD, 32'd40, 4'hF, slverr);
  reg_write_status(REG_TIM_CFG, 32'd11, 4'hF, slverr);
  reg_write_status(REG_LINK_CFG, 32'd0, 4'hF, slverr);
  reg_write_status(REG_IRQ_MASK, 32'hFFFF_FF00, 4'h2, slverr);
  reg_write_status(lnk_addr(0, LNK_CFG), 32'h0FFF_0000, 4'hC, slverr);
  reg_read(16'h002C, data);
  reg_read(lnk_addr(nl, LNK_CFG), data);
  reg_read(OVL_BASE + 16'(8 * (num_barrel + 2 * num_endcap)), data);
  reg_read(REG_IRQ_MASK, data);
  reg_read(REG_CMD, data);
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++) reg_read(OVL_BASE + 16'(4 * e), data);
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++) reg_read(ISO_BASE + 16'(4 * e), data);
  for (int e = 0; e < 5; e++) reg_read(ISO_SELF_BASE + 16'(4 * e), data);
  reg_read(REG_ISO_PT_MIN, data);

  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  check_arm_position(all_links());
  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  if (target) begin
    cal_read_scan(all_links());
    age = max_age(all_links());
    cal_target(all_links(), age);
    check_cal_done(all_links(), "target mode");
  end else begin
    equalize_ages(all_links(), age);
  end
  cal_report(all_links());
  go_operational(all_links(), age, '0);

  cand_mode = mode;
  reg_write(REG_IRQ_MASK, 32'h3F);
  run_checked(xings);
  if (vif.irq) tb_error("irq set after a clean run");
  for (int l = 0; l < nl; l++) begin
    expect_flags(l, 4'h0, 4'hF, "clean run");
    read_status(l, status);
    if (!status[ST_UP] || !status[ST_ADMITTED])
      tb_error($sformatf("link %0d status %03h after the run", l, status[8:0]));
    read_counts(l, code, frame);
    if (code != 0 || frame != 0)
      tb_error($sformatf("link %0d counts %0d code, %0d frame errors on a clean line", l, code, frame));
  end
endtask

// PHASE SWEEP
int sweep_ref[MAX_LINKS];
string sweep_row[MAX_LINKS];
longint sweep_worst_fs;
string sweep_worst_at;

task sweep_point(input string mode, input int batch, input int delta, input bit in_range);
  linkset_t flagged;
  linkset_t up;
  logic [3:0] flags[MAX_LINKS];
  int unused[MAX_LINKS];
  longint lat_min[MAX_LINKS];
  longint lat_max[MAX_LINKS];
  longint strobe_fs;
  longint lat;
  longint end_edge;
  int seen;
  int frames;
  int bcid;
  string mark;
  log_point($sformatf("%s batch %0d delta %0d", mode, batch, delta));
  for (int l = 0; l < nl; l++) phy_reset(l, sweep_ref[l] + delta, 5, 0);
  wait_xings(10);
  align_links(all_links());
  wait_xings(cal_settle);
  clear_flags(all_links());
  for (int l = 0; l < nl; l++) begin
    unused[l]  = 0;
    lat_min[l] = 64'h7FFF_FFFF_FFFF_FFFF;
    lat_max[l] = -64'h7FFF_FFFF_FFFF_FFFF;
  end
  if (in_range) log_check(1'b1);
  seen = tx_frames;
  frames = 0;
  end_edge = sys_edge + 8 * CYC;
  while (sys_edge < end_edge) begin
    @(posedge vif.clk_sys);
    if (tx_frames == seen) continue;
    seen = tx_frames;
    frames++;
    strobe_fs = sys_edge_fs(tx_last_edge - tx_start);
    for (int l = 0; l < nl; l++) begin
      if (cfg_bofs[l] == reg_trig_age && !tx_last_map[l]) unused[l]++;
      bcid = pos_mod(tx_last_bcid + reg_trig_age - cfg_bofs[l], reg_orbit);
      lat = strobe_fs + T_SYS_FS - lk_eof_fs[l][bcid];
      if (lat < lat_min[l]) lat_min[l] = lat;
      if (lat > lat_max[l]) lat_max[l] = lat;
    end
  end
  if (in_range) log_check(1'b0);
  read_linkset(REG_LINK_FLAGGED, flagged);
  read_linkset(REG_LINK_UP, up);
  for (int l = 0; l < nl; l++) begin
    flags[l] = 4'h0;
    if (flagged[l]) read_sticky(l, flags[l]);
    if (!up[l]) mark = "D";
    else if (flags[l][STK_BCID] && flags[l][STK_CRC]) mark = "X";
    else if (flags[l][STK_BCID]) mark = "B";
    else if (flags[l][STK_CRC]) mark = "C";
    else if (flags[l][STK_RX] || flags[l][STK_DOWN]) mark = "R";
    else if (unused[l] > 0) mark = "U";
    else mark = ".";
    sweep_row[l] = {sweep_row[l], mark};
    $display("map: %s %s link %0d ref %0d run %0d bcid %0d crc %0d rx %0d down %0d up %0d unused %0d/%0d latency %.3f..%.3f ns",
             mode, link_kind(l), l, sweep_ref[l], delta, flags[l][STK_BCID], flags[l][STK_CRC],
             flags[l][STK_RX], flags[l][STK_DOWN], up[l], unused[l], frames, real'(lat_min[l]) / 1e6,
             real'(lat_max[l]) / 1e6);
    if (in_range && mark != ".")
      tb_error($sformatf("sweep %s: link %0d ref %0d run %0d shows '%s'", mode, l, sweep_ref[l], delta, mark));
    if (in_range && mode == "min" && mark == ".") begin
      if (lat_max[l] > 64'd35_000_000)
        tb_error($sformatf("sweep: link %0d ref %0d run %0d latency %.3f ns above 35 ns", l, sweep_ref[l],
                           delta, real'(lat_max[l]) / 1e6));
      if (lat_max[l] > sweep_worst_fs) begin
        sweep_worst_fs = lat_max[l];
        sweep_worst_at = $sformatf("link %0d (%s) ref %0d UI run %0d UI", l, link_kind(l), sweep_ref[l], delta);
      end
    end
  end
endtask

task test_sweep();
  int batches;
  int deltas[$];
  int in_type;
  int count;
  int age;
  int age_t[MAX_LINKS];
  int votes[64];
  int best;
  bit full;
  full = $test$plusargs("sweep_full");
  batches = full ? 20 : 4;
  if (full) begin
    for (int d = -160; d <= 160; d += 4) deltas.push_back(d);
  end else begin
    for (int d = -160; d < -20; d += 10) deltas.push_back(d);
    for (int d = -20; d <= 20; d += 4) deltas.push_back(d);
    for (int d = 30; d <= 160; d += 10) deltas.push_back(d);
  end
  sweep_worst_fs = 0;
  sweep_worst_at = "none";

  for (int b = 0; b < batches; b++) begin
    // reference phases spread over the crossing, per link type
    for (int l = 0; l < nl; l++) begin
      in_type = (l < num_barrel) ? l : l - num_barrel;
      count = (l < num_barrel) ? num_barrel : num_endcap;
      sweep_ref[l] = ((in_type * batches + b) * UI_PER_XING) / (count * batches);
      sweep_row[l] = "";
    end
    if (b == 0) begin
      for (int l = 0; l < nl; l++) lk_phase[l] = sweep_ref[l];
      bring_up(20, 0, 0, 0, 1'b0);
    end else begin
      for (int l = 0; l < nl; l++) phy_reset(l, sweep_ref[l], 5, 0);
      wait_xings(10);
    end
    log_point($sformatf("calibration batch %0d", b));
    cal_write_side(all_links());
    check_cal_done(all_links(), "write side");
    check_arm_position(all_links());
    cal_read_minlat(all_links());
    check_cal_done(all_links(), "read side");
    cal_report(all_links());
    equalize_ages(all_links(), age);
    for (int l = 0; l < nl; l++) lnk_cfg_apply(l);
    set_trig_age(age);
    wait_xings(4);

    foreach (deltas[i]) sweep_point("min", b, deltas[i], deltas[i] >= -20 && deltas[i] <= 20);

    // oldest usable age of the raw window, one crossing short of the oldest error-free one
    for (int l = 0; l < nl; l++) phy_reset(l, sweep_ref[l], 5, 0);
    wait_xings(10);
    cal_read_scan(all_links());
    check_cal_done(all_links(), "read scan");
    for (int a = 0; a < 64; a++) votes[a] = 0;
    for (int l = 0; l < nl; l++) begin
      age_t[l] = cal_age_old[l] - 1;
      if (age_t[l] < cal_age_min[l]) tb_error($sformatf("link %0d has no usable window", l));
      cfg_offset[l] = pos_mod(cal_offset_min[l] - (age_t[l] - cal_age_min[l]), 8);
      cfg_bofs[l] = age_t[l];
      lnk_cfg_apply(l);
      if (age_t[l] >= 0 && age_t[l] < 64) votes[age_t[l]]++;
      $display("oldest: link %0d %s ref %0d: ages %0d..%0d, usable %0d, RD_OFFSET %0d", l, link_kind(l),
               sweep_ref[l], cal_age_min[l], cal_age_old[l], age_t[l], cfg_offset[l]);
    end
    best = 0;
    for (int a = 0; a < 64; a++) if (votes[a] > votes[best]) best = a;
    set_trig_age(best);
    for (int d = -20; d <= 20; d += 10) sweep_point("oldest", b, d, 1'b1);

    for (int l = 0; l < nl; l++) begin
      cfg_offset[l] = cal_offset_min[l];
      cfg_bofs[l] = cal_age_min[l];
    end
    $display("map: batch %0d, minimum latency, running offsets %0d to %0d UI", b, deltas[0],
             deltas[deltas.size()-1]);
    for (int l = 0; l < nl; l++) begin
      $display("map: %s ref %3d |%s|", link_kind(l), sweep_ref[l],
               sweep_row[l].substr(0, deltas.size() - 1));
    end
  end
  $display("sweep: worst synchronization latency %.3f ns at %s", real'(sweep_worst_fs) / 1e6,
           sweep_worst_at);
endtask

// 20 PHY RESETS PER LINK IN TARGET MODE
task test_phyreset(input int rounds);
  int age;
  int offset_words[MAX_LINKS];
  int start[MAX_LINKS];
  int choice;
  int probe;
  bit ok;
  random_phases(1'b0);
  bring_up(32, 0, tb_rand(11), 2, 1'b1);
  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  cal_read_scan(all_links());
  age = max_age(all_links()) + 1;
  for (int l = 0; l < nl; l++) if (age > cal_age_old[l] - 1) age = max_age(all_links());
  cal_target(all_links(), age);
  check_cal_done(all_links(), "target mode");
  cal_report(all_links());
  go_operational(all_links(), age, '0);
  for (int l = 0; l < nl; l++) offset_words[l] = 0;

  log_check(1'b1);
  wait_xings(4);

  // one link realigned alone at the age furthest above its minimum
  probe = 0;
  for (int l = 0; l < nl; l++) if (age - cal_age_min[l] > age - cal_age_min[probe]) probe = l;
  log_point($sformatf("realign link %0d alone, %0d crossings above its minimum age", probe,
                      age - cal_age_min[probe]));
  align_links(single(probe));
  wait_xings(12);
  expect_flags(probe, 4'h0, 4'h3, "realign in target mode");

  for (int r = 0; r < rounds; r++) begin
    log_point($sformatf("reset round %0d", r));
    for (int l = 0; l < nl; l++) start[l] = tb_rand(8);
    for (int t = 0; t < 8; t++) begin
      for (int l = 0; l < nl; l++) begin
        if (start[l] != t) continue;
        choice = offset_words[l] - 1 + tb_rand(3);
        if (choice < -1) choice = -1;
        if (choice > 1) choice = 1;
        offset_words[l] = choice;
        log_dc(l, 1'b1);
        phy_reset(l, phase_cal[l] + UI_PER_WORD * choice, 20 + tb_rand(200), tb_rand(17));
      end
      wait_xings(1);
    end
    wait_up(all_links(), 60, ok);
    if (!ok) tb_error($sformatf("links not up again after reset round %0d", r));
    wait_xings(2);
    for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
    wait_xings(4);
  end
  log_check(1'b0);
  for (int l = 0; l < nl; l++) expect_flags(l, 4'h0, 4'h3, "after the PHY resets");
endtask

// CORNER CASES
int corner_arm_hits[2][8];
int corner_wraps;

task test_corner();
  int age;
  int label_wrap;
  longint bunch;
  longint probe;
  int want;
  int ref_age;
  longint lat_before[MAX_LINKS];
  longint lat;
  int moves[4] = '{1, -1, -1, 1};
  int offset_words;
  int links[2];
  bit ok;
  int boundary;

  // phases one UI after and one UI before a word edge
  for (int l = 0; l < nl; l++) lk_phase[l] = UI_PER_WORD * (l % 8) + ((l % 2 == 1) ? 1 : 19);
  bring_up(24, 2, 0, 0, 1'b0);

  // labels chosen so that the step 0 BCID is ORBIT_LEN - 1 and the next frame's is 0
  for (int l = 0; l < nl; l++) begin
    if (l % 2 == 1) continue;
    probe = predict_read_bunch(l, 0, 4, 100, 110);
    ref_age = int'(110 - probe);
    label_wrap = pos_mod(1 - ref_age, orbit_len);
    lk_label[l] = label_wrap;
  end
  wait_xings(2);

  // write side: every step against the arm window rule, the wrap inside the sweep
  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  for (int l = 0; l < nl; l++) begin
    for (int d = 0; d < 8; d++) begin
      bunch = predict_read_bunch(l, d, 4, cal_pulse_xing[l][d], cal_latch_xing[l][d]);
      want = pos_mod(int'(bunch % longint'(orbit_len)) - lk_label[l], orbit_len);
      corner_arm_hits[(l < num_barrel) ? 0 : 1][predict_arm_position(l, d)]++;
      if (cal_sample[l][d] != want)
        tb_error($sformatf("link %0d phase %0d WR_DELAY %0d (window position %0d): BCID %0d, expected %0d",
                           l, lk_phase[l], d, predict_arm_position(l, d), cal_sample[l][d], want));
    end
    if (cal_sample[l][0] == orbit_len - 1 && cal_sample[l][cal_change[l]] == 0) corner_wraps++;
  end
  check_arm_position(all_links());
  for (int t = 0; t < 2; t++) begin
    $display("corner: %s arming positions %0d %0d %0d %0d %0d %0d %0d %0d", (t != 0) ? "endcap" : "barrel",
             corner_arm_hits[t][0], corner_arm_hits[t][1], corner_arm_hits[t][2], corner_arm_hits[t][3],
             corner_arm_hits[t][4], corner_arm_hits[t][5], corner_arm_hits[t][6], corner_arm_hits[t][7]);
    if (corner_arm_hits[t][0] == 0 || corner_arm_hits[t][7] == 0)
      tb_error("pulse on the end-of-frame word (position 0) or position 7 not reached");
  end
  $display("corner: %0d links saw the BCID wrap between step 0 and step c", corner_wraps);
  if (corner_wraps == 0) tb_error("no calibration crossed the orbit wrap");

  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  for (int l = 0; l < nl; l++) begin
    bunch = predict_read_bunch(l, cfg_delay[l], cfg_offset[l], cal_pulse_xing[l][8], cal_latch_xing[l][8]);
    want = pos_mod(reg_bc_load - (int'(bunch % longint'(orbit_len)) - lk_label[l]), orbit_len);
    if (want != cal_age_min[l])
      tb_error($sformatf("link %0d: minimum-latency age %0d, expected %0d", l, cal_age_min[l], want));
  end
  equalize_ages(all_links(), age);
  cal_report(all_links());
  go_operational(all_links(), age, '0);

  // equal-pT overlap pairs across the barrel to endcap boundaries
  program_overlap(1'b0);
  for (int i = 0; i < 4; i++) begin
    boundary = (i == 0) ? 0 : (i == 1) ? num_endcap / 2 - 1 : (i == 2) ? num_endcap / 2 : num_endcap - 1;
    straddle_endcap[i] = num_barrel + boundary;
    straddle_barrel[i] = (boundary / (num_endcap / 2)) * (num_barrel / 2) +
        ((boundary % (num_endcap / 2)) * (num_barrel / 2)) / (num_endcap / 2);
    reg_write(OVL_BASE + 16'(8 * (num_barrel + num_endcap + boundary)),
              32'h0001_0000 | (straddle_roi_b << 8) | straddle_roi_a);
  end
  cand_mode = MODE_STRADDLE;
  wait_xings(2);
  run_checked(60);
  cand_mode = MODE_MIX;
  program_overlap(1'b1);

  // latency moves both ways after PHY resets
  links[0] = 1;
  links[1] = num_barrel + 2;
  log_check(1'b1);
  wait_xings(4);
  for (int i = 0; i < 2; i++) lat_before[links[i]] = last_latency(links[i]);
  offset_words = 0;
  foreach (moves[m]) begin
    offset_words += moves[m];
    log_point($sformatf("latency move %0d", offset_words));
    for (int i = 0; i < 2; i++) begin
      log_dc(links[i], 1'b1);
      phy_reset(links[i], phase_cal[links[i]] + UI_PER_WORD * offset_words, 40, 0);
    end
    wait_xings(2);
    wait_up(all_links(), 40, ok);
    if (!ok) tb_error("links not up after a latency move");
    wait_xings(3);
    for (int i = 0; i < 2; i++) begin
      log_dc(links[i], 1'b0);
      lat = last_latency(links[i]);
      if (lat != lat_before[links[i]] - longint'(offset_words) * WORD_FS)
        tb_error($sformatf("link %0d moved by %0d words: latency %.3f ns, expected %.3f ns", links[i],
                           offset_words, real'(lat) / 1e6,
                           real'(lat_before[links[i]] - longint'(offset_words) * WORD_FS) / 1e6));
    end
    wait_xings(4);
  end
  log_check(1'b0);
endtask

// Synchronization latency of the frame the last TX frame used from a link.
function longint last_latency(int link);
  int bcid;
  bcid = pos_mod(tx_last_bcid + reg_trig_age - cfg_bofs[link], reg_orbit);
  return sys_edge_fs(tx_last_edge - tx_start) + T_SYS_FS - lk_eof_fs[link][bcid];
endfunction

// CODE ERRORS, IDLE LINES AND FRAME FAULTS
task test_errors();
  int age;
  int code;
  int frame;
  logic [31:0] status;
  linkset_t damaged;
  linkset_t lock_loss;
  int kmis_link;
  int step;
  bit ok;
  random_phases(1'b0);
  bring_up(32, 0, tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  clear_counts(all_links());
  reg_write(REG_IRQ_MASK, 32'h3C);
  wait_xings(2);
  clear_flags(all_links());
  log_check(1'b1);
  wait_xings(6);

  damaged = '0;
  lock_loss = '0;
  kmis_link = 3;
  step = 0;

  // faults that cost single frames, lock kept
  log_point("burst of 5 words");
  lk_burst_len[0] = 5;
  lk_burst_fs[0] = now_fs();
  damaged[0] = 1'b1;
  wait_xings(3);
  log_point("one error every 37 words");
  lk_err_every[1] = 37;
  damaged[1] = 1'b1;
  wait_xings(30);
  lk_err_every[1] = 0;
  log_point("disparity errors");
  for (int i = 0; i < 3; i++) begin
    lk_disp_fs[2] = now_fs();
    wait_xings(3);
  end
  damaged[2] = 1'b1;
  log_point("misplaced K29.7");
  lk_kmis_fs[kmis_link] = now_fs();
  damaged[kmis_link] = 1'b1;
  for (int i = 0; i < 8; i++) begin
    read_status(kmis_link, status);
    if (!status[ST_LOCK] || !status[ST_UP])
      tb_error($sformatf("misplaced K29.7: link %0d status %03h, lock or up lost", kmis_link, status[8:0]));
    wait_xings(1);
  end
  log_point("short frame");
  lk_short_fs[4] = now_fs();
  damaged[4] = 1'b1;
  wait_xings(3);
  log_point("long frame");
  lk_long_fs[5] = now_fs();
  damaged[5] = 1'b1;
  lk_kmis_fs[num_barrel] = now_fs();
  damaged[num_barrel] = 1'b1;
  lk_long_fs[num_barrel+1] = now_fs();
  damaged[num_barrel+1] = 1'b1;
  lk_burst_len[num_barrel+2] = 12;
  lk_burst_fs[num_barrel+2] = now_fs();
  damaged[num_barrel+2] = 1'b1;
  wait_xings(6);

  // faults that lose lock: long burst, idle line, word slips without reset
  log_point("lock loss");
  for (int i = 3; i <= 6; i++) begin
    lock_loss[num_barrel+i] = 1'b1;
    log_dc(num_barrel + i, 1'b1);
  end
  lk_burst_len[num_barrel+3] = 60;
  lk_burst_fs[num_barrel+3] = now_fs();
  lk_idle[num_barrel+4] = 1'b1;
  lk_slip_req[num_barrel+5]++;
  lk_slip_req[num_barrel+6]--;
  wait_xings(20);
  lk_idle[num_barrel+4] = 1'b0;
  wait_up(all_links(), 60, ok);
  if (!ok) tb_error("links not up again after losing lock");
  wait_xings(2);
  for (int i = 3; i <= 6; i++) log_dc(num_barrel + i, 1'b0);
  wait_xings(20);
  log_check(1'b0);

  if (!vif.irq) tb_error("irq low with RX_ERR flags set and unmasked");
  for (int l = 0; l < nl; l++) begin
    read_counts(l, code, frame);
    if (code != ((lk_cnt_code[l] > 255) ? 255 : lk_cnt_code[l]))
      tb_error($sformatf("link %0d CODE_ERR %0d, expected %0d", l, code, lk_cnt_code[l]));
    if (lock_loss[l]) begin
      if (l == num_barrel + 3 && frame < 3)
        tb_error($sformatf("link %0d FRAME_ERR %0d after losing lock", l, frame));
    end else if (frame != ((lk_cnt_fault[l] > 255) ? 255 : lk_cnt_fault[l])) begin
      tb_error($sformatf("link %0d FRAME_ERR %0d, expected %0d periods with any fault", l, frame,
                         lk_cnt_fault[l]));
    end
    if (lock_loss[l]) expect_flags(l, 4'b1000, 4'b1010, "lock loss");
    else if (damaged[l]) expect_flags(l, 4'b0100, 4'b1110, "damaged frames");
    else expect_flags(l, 4'b0000, 4'b1111, "clean link");
  end
  clear_flags(all_links());
  repeat (3) @(posedge vif.clk_sys);
  if (vif.irq) tb_error("irq still high after clearing every flag");
endtask

// RESETS IN MID-TRAFFIC
task test_resets();
  int age;
  logic [31:0] data;
  logic [31:0] status;
  bit ok;
  bit slverr;
  int saved_bofs[MAX_LINKS];
  int saved_delay[MAX_LINKS];
  int saved_offset[MAX_LINKS];
  int saved_orbit;
  int saved_bc_load;
  int saved_age;
  int grid;
  int link;
  longint target_edge;
  random_phases(1'b0);
  bring_up(32, 1, 3, 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  wait_xings(10);

  // pulses in mid-traffic: a link is out for the pulse crossing and the three after it
  log_point("realign every link");
  align_links(all_links());
  wait_xings(8);
  log_point("realign one link");
  align_links(single(6));
  wait_xings(8);

  // lnk_rst_n alone, clock running, long and short
  log_point("link reset");
  link = 2;
  log_dc(link, 1'b1);
  lk_rst_edges[link] = 100;
  lk_rst_req[link]++;
  wait_xings(4);
  read_status(link, status);
  if (!status[ST_RESET] || status[ST_UP]) tb_error($sformatf("link %0d in reset reads status %03h", link, status[8:0]));
  link = num_barrel + 3;
  log_dc(link, 1'b1);
  lk_rst_edges[link] = 1;
  lk_rst_req[link]++;
  wait_xings(10);
  wait_up(all_links(), 40, ok);
  if (!ok) tb_error("links not up again after a link reset");
  expect_flags(2, 4'b1000, 4'b1111, "link reset");
  expect_flags(num_barrel + 3, 4'b1000, 4'b1111, "short link reset");
  clear_flags(all_links());
  wait_xings(2);
  log_dc(2, 1'b0);
  log_dc(num_barrel + 3, 1'b0);
  wait_xings(6);

  // PHY reset followed by idle words, restarted by auto-realign
  log_point("PHY reset with idle words");
  link = 5;
  log_dc(link, 1'b1);
  phy_reset(link, phase_cal[link] + 20, 30, 40);
  wait_xings(3);
  wait_up(all_links(), 40, ok);
  if (!ok) tb_error("link not up again after a PHY reset with idle words");
  wait_xings(2);
  log_dc(link, 1'b0);
  wait_xings(6);

  // error burst over the arm window: start missed, then retried by hand and by auto-realign
  log_point("start missed");
  link = num_barrel + 1;
  reg_write(REG_LINK_CFG, 32'd8);
  cfg_auto[link] = 1'b0;
  lnk_cfg_apply(link);
  log_dc(link, 1'b1);
  wait_cycle(0);
  lk_burst_len[link] = 40;
  lk_burst_fs[link] = now_fs();
  align_links(single(link));
  wait_xings(8);
  read_status(link, status);
  if (!status[ST_START_MISSED] || status[ST_RUN] || status[ST_UP] || !status[ST_LOCK])
    tb_error($sformatf("burst over the arm window: link %0d status %03h", link, status[8:0]));
  expect_flags(link, 4'b1000, 4'b1000, "start missed");
  align_links(single(link));
  wait_up(all_links(), 20, ok);
  if (!ok) tb_error("link not up after a pulse that followed a start missed");
  cfg_auto[link] = 1'b1;
  lnk_cfg_apply(link);
  wait_cycle(0);
  lk_burst_len[link] = 40;
  lk_burst_fs[link] = now_fs();
  align_links(single(link));
  wait_xings(8);
  wait_up(all_links(), 30, ok);
  if (!ok) tb_error("auto-realign did not retry after a start missed");
  wait_xings(2);
  log_dc(link, 1'b0);
  reg_write(REG_LINK_CFG, 32'd4);
  clear_flags(all_links());
  wait_xings(6);
  log_check(1'b0);

  // rst_sys_n alone: a transfer waits through the reset, a BCR inside the reset is ignored
  for (int l = 0; l < nl; l++) begin
    saved_bofs[l] = cfg_bofs[l];
    saved_delay[l] = cfg_delay[l];
    saved_offset[l] = cfg_offset[l];
  end
  saved_orbit = reg_orbit;
  saved_bc_load = reg_bc_load;
  saved_age = reg_trig_age;
  grid = int'(tx_last_edge % CYC);
  target_edge = ((sys_edge / CYC) / longint'(orbit_len) + 1) * longint'(orbit_len) * CYC - 3 * CYC;
  while (sys_edge < target_edge) @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 2);
  log_point("system reset with a pending read");
  sys_reset_assert();
  apb_wait_limit = 200;
  fork
    reg_read(REG_ID, data);
  join_none
  wait_xings(6);
  sys_reset_release();
  wait_xings(1);
  if (data != 32'h534D_0102) tb_error($sformatf("read across the system reset returned %08h", data));
  apb_wait_limit = 64;

  // second reset, a write in the first cycle after release
  wait_xings(2);
  log_point("system reset with a write after release");
  sys_reset_assert();
  wait_xings(3);
  sys_reset_release();
  reg_write_status(REG_TRIG_AGE, 32'd7, 4'hF, slverr);
  if (slverr) tb_error("write in the first cycle after the system reset refused");
  reg_read(REG_TRIG_AGE, data);
  if (data != 32'd7) tb_error($sformatf("TRIG_AGE reads %0d after a write in the first cycle", data));
  reg_trig_age = 7;

  // restore the configuration and realign
  reg_write(REG_TIM_CFG, 32'd3);
  set_global(saved_orbit, saved_bc_load, 0);
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++)
    reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  restore_isolation();
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = 1'b0;
    cfg_delay[l] = saved_delay[l];
    cfg_offset[l] = saved_offset[l];
    cfg_bofs[l] = saved_bofs[l];
    lnk_cfg_apply(l);
  end
  for (int i = 0; i < 2 * orbit_len + 4 && timing_start < 0; i++) wait_xings(1);
  wait_xings(6);
  for (int l = 0; l < nl; l++) lnk_cfg_apply(l);
  go_operational(all_links(), saved_age, '0);
  if (int'(tx_last_edge % CYC) != grid)
    tb_error($sformatf("output frames moved from cycle %0d to %0d after the system reset", grid,
                       tx_last_edge % CYC));
  run_checked(20);
endtask

// STOPPED LINK CLOCK
// At the shortest orbit slot and BCID come round together 16 crossings after
// the stop, so the link must be out well before that. Auto-realign keeps
// pulsing the link, and none of these pulses may bring it back.
task stop_links(input int links[], input int xings_limit);
  int gone;
  int dead;
  string trace;
  logic [31:0] status;
  bit ok;
  foreach (links[i]) begin
    log_point($sformatf("clock of link %0d stopped, ORBIT_LEN %0d", links[i], orbit_len));
    wait_xings(3 + 5 * i);
    lk_stop[links[i]] = 1'b1;
    gone = -1;
    dead = -1;
    trace = "";
    for (int x = 0; x < 48; x++) begin
      wait_xings(1);
      read_status(links[i], status);
      trace = {trace, $sformatf(" %02h", status[7:0])};
      if (gone < 0 && !status[ST_UP]) begin
        gone = x + 1;
        $display("stopclk: link %0d status %03h when it left the trigger", links[i], status[8:0]);
      end
      if (dead < 0 && !status[ST_ALIVE]) dead = x + 1;
      if ((gone >= 0 && status[ST_UP]) || (dead >= 0 && status[ST_ALIVE]))
        tb_error($sformatf("stopped link %0d up or alive again without its clock", links[i]));
    end
    $display("stopclk: link %0d left the trigger after %0d crossings, ALIVE clear after %0d", links[i],
             gone, dead);
    $display("stopclk: LNK_STATUS per crossing:%s", trace);
    if (dead < 0 || dead > xings_limit)
      tb_error($sformatf("stopped link %0d still alive after %0d crossings", links[i], xings_limit));
    expect_flags(links[i], 4'b1000, 4'b1000, "stopped clock");
    log_dc(links[i], 1'b1);
    lk_stop[links[i]] = 1'b0;
    wait_up(all_links(), 40, ok);
    if (!ok) tb_error($sformatf("link %0d not up again after its clock returned", links[i]));
    wait_xings(2);
    log_dc(links[i], 1'b0);
    clear_flags(all_links());
  end
endtask

task test_stopclk();
  int age;
  int saved_bofs[MAX_LINKS];
  int saved_delay[MAX_LINKS];
  int saved_offset[MAX_LINKS];
  random_phases(1'b0);
  bring_up(16, 0, 0, 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  wait_xings(8);
  // Read once per crossing over APB, so one crossing is added to the
  // watchdog bound of four crossings and its synchronizer.
  stop_links('{1, num_barrel + 2, 5, num_barrel + 9}, 6);
  wait_xings(8);
  log_check(1'b0);

  // Same calibration at the full orbit, after a system reset
  for (int l = 0; l < nl; l++) begin
    saved_bofs[l] = cfg_bofs[l];
    saved_delay[l] = cfg_delay[l];
    saved_offset[l] = cfg_offset[l];
  end
  log_point("system reset, ORBIT_LEN 3564");
  sys_reset_assert();
  orbit_len = 3564;
  wait_xings(3);
  sys_reset_release();
  reg_write(REG_TIM_CFG, 32'd0);
  set_global(3564, 0, 0);
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++)
    reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  restore_isolation();
  // AUTO is set after reset, so every locked link has a request pending
  // until the first BCR, and WR_DELAY can only be written after it.
  for (int i = 0; i < 2 * orbit_len + 4 && timing_start < 0; i++) wait_xings(1);
  if (timing_start < 0) tb_error("no BCR after the system reset");
  wait_xings(12);
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = 1'b0;
    cfg_delay[l] = saved_delay[l];
    cfg_offset[l] = saved_offset[l];
    cfg_bofs[l] = saved_bofs[l];
    lnk_cfg_apply(l);
  end
  go_operational(all_links(), age, '0);
  log_check(1'b1);
  wait_xings(8);
  stop_links('{num_barrel + 4, 2}, 6);
  wait_xings(8);
  log_check(1'b0);
endtask

// ADMISSION OF LINKS WITH UNEQUAL FRAME AGES
task test_admit();
  int ages[$];
  int seen[64];
  logic [31:0] status;
  linkset_t masked;
  int admitted;
  int refused;
  random_phases(1'b0);
  bring_up(32, 0, 0, 2, 1'b1);
  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  cal_report(all_links());
  for (int a = 0; a < 64; a++) seen[a] = 0;
  for (int l = 0; l < nl; l++) begin
    if (seen[cal_age_min[l]] == 0) ages.push_back(cal_age_min[l]);
    seen[cal_age_min[l]]++;
  end
  if (ages.size() < 2) tb_error("every link has the same age, admission not exercised");
  masked = '0;
  masked[num_barrel + 1] = 1'b1;
  go_operational(all_links(), ages[0], masked);
  foreach (ages[i]) begin
    log_point($sformatf("TRIG_AGE %0d", ages[i]));
    set_trig_age(ages[i]);
    wait_xings(2);
    admitted = 0;
    refused = 0;
    for (int l = 0; l < nl; l++) begin
      read_status(l, status);
      if (status[ST_ADMITTED] != (cfg_bofs[l] == ages[i] && !masked[l]))
        tb_error($sformatf("link %0d BCID_OFS %0d, TRIG_AGE %0d, mask %0d: ADMITTED %0d", l, cfg_bofs[l],
                           ages[i], masked[l], status[ST_ADMITTED]));
      if (!status[ST_UP]) tb_error($sformatf("link %0d not up", l));
      if (status[ST_ADMITTED]) admitted++;
      else refused++;
    end
    $display("admit: TRIG_AGE %0d admits %0d links and leaves %0d out", ages[i], admitted, refused);
    run_checked(30);
  end

  log_point("target mode");
  cal_read_scan(all_links());
  cal_target(all_links(), max_age(all_links()));
  check_cal_done(all_links(), "target mode");
  cal_report(all_links());
  go_operational(all_links(), max_age(all_links()), masked);
  run_checked(30);
endtask

// CALIBRATION WITH INVALID SAMPLES
task test_calerr();
  int ref_delay[MAX_LINKS];
  int age;
  random_phases(1'b1);
  bring_up(32, 0, 0, 0, 1'b0);
  cal_write_side(all_links());
  check_cal_done(all_links(), "clean write side");
  check_arm_position(all_links());
  for (int l = 0; l < nl; l++) begin
    ref_delay[l] = cfg_delay[l];
    for (int d = 0; d < 8; d++) cal_ref_bcid[l][d] = cal_sample[l][d];
  end

  log_point("calibration with faults");
  cal_fault = 1;
  cal_invalid_steps = 0;
  cal_write_side(all_links());
  cal_fault = 0;
  check_cal_done(all_links(), "write side with faults");
  for (int l = 0; l < nl; l++) begin
    if (cfg_delay[l] != ref_delay[l])
      tb_error($sformatf("link %0d: WR_DELAY %0d with faults, %0d without", l, cfg_delay[l], ref_delay[l]));
  end
  $display("calerr: %0d invalid samples repeated, %0d latched frames damaged", cal_invalid_steps,
           cal_damaged_latches);
  if (cal_invalid_steps == 0 || cal_damaged_latches == 0) tb_error("no invalid sample was produced");

  log_point("calibration without BCR");
  ttc_bcr_enable = 1'b0;
  cal_write_side(all_links());
  ttc_bcr_enable = 1'b1;
  for (int l = 0; l < nl; l++) begin
    if (cal_result[l] != CAL_NO_BCR)
      tb_error($sformatf("link %0d ends with '%s' without BCR", l, cal_result_name(cal_result[l])));
  end
  wait_xings(2 * orbit_len);

  align_min_latency(age);
  run_checked(20);
endtask

// CONFIGURATION WRITES THAT MEET TRAFFIC
// smp_tb_txmon keeps every TX frame here while tx_keep is set.
static bit tx_keep;
static longint tx_kept_edge[$];
static logic [22*64-1:0] tx_kept_words[$];

localparam int MEET_TRIG = 0;
localparam int MEET_OFS = 1;
localparam int MEET_SAME = 2;
localparam int MEET_ORBIT = 3;
localparam int MEET_SETUP = 4;

typedef struct {
  longint applied;  // edge that starts the completing cycle
  int kind;
  int link;
  int value;  // TRIG_AGE, ORBIT_LEN or the whole LNK_CFG word
} meet_write_t;

meet_write_t meet_writes[$];
longint meet_exact_edge;  // strobe edge of the first crossing checked exactly
int meet_trig0;
int meet_orbit0;
int meet_bofs0[MAX_LINKS];
int meet_offset0[MAX_LINKS];
int meet_age[MAX_LINKS];  // BCID_OFS that the frames of a link pass
longint meet_unknown_from[MAX_LINKS];  // used bit not predicted between these strobe edges
longint meet_unknown_to[MAX_LINKS];
int meet_cover[5][11];  // frames with candidates in the crossing of a write and the two after
int meet_held[5][11];  // links held out by a write although their frame was good
int meet_late[5][11];  // frames with used links whose label a write in flight could change
int meet_frames;
int meet_exact;
int meet_with_cand;
int meet_reads;
int meet_errors;
int meet_fails[string];  // errors by step and kind
string meet_step = "alignment";

// The first five errors of each step and kind are shown.
function void meet_error(string kind, string text);
  string key;
  key = {meet_step, " ", kind};
  meet_fails[key]++;
  meet_errors++;
  if (meet_fails[key] <= 5) tb_error(text);
  else tb_errors++;
endfunction

// Candidate word of the link model in MODE_MIX, from sender crossing, link and slot.
function logic [15:0] meet_cand_word(longint bunch, int link, int slot);
  longint unsigned h;
  longint unsigned scene;
  int level;
  int pt;
  int roi;
  h = hash3(longint'(bunch), longint'(link), longint'(slot));
  scene = hash3(longint'(bunch), 64'd1000, 64'd0);
  level = 1 + int'(hash3(longint'(bunch), 64'd1001, 64'd0) % 15);
  roi = ((h >> 16) % 4 == 0) ? int'((h >> 20) % 4) : int'((h >> 24) % 256);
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
  return {4'(h >> 32), 4'(pt), 8'(roi)};
endfunction

// REGISTER VALUES BY CYCLE
// A value is held from the cycle that completes its write, and an LNK_CFG
// write reaches the link configuration one cycle later.
function int meet_trig_at(longint cycle_edge);
  int value;
  value = meet_trig0;
  foreach (meet_writes[i])
    if (meet_writes[i].kind == MEET_TRIG && meet_writes[i].applied <= cycle_edge) value = meet_writes[i].value;
  return value;
endfunction

function int meet_orbit_at(longint cycle_edge);
  int value;
  value = meet_orbit0;
  foreach (meet_writes[i])
    if (meet_writes[i].kind == MEET_ORBIT && meet_writes[i].applied <= cycle_edge) value = meet_writes[i].value;
  return value;
endfunction

function bit meet_is_cfg(int i, int link);
  return meet_writes[i].link == link && (meet_writes[i].kind == MEET_OFS ||
                                         meet_writes[i].kind == MEET_SAME || meet_writes[i].kind == MEET_SETUP);
endfunction

function int meet_bofs_at(int link, longint cycle_edge, int delay);
  int value;
  value = meet_bofs0[link];
  foreach (meet_writes[i])
    if (meet_is_cfg(i, link) && meet_writes[i].applied + longint'(delay) <= cycle_edge)
      value = (meet_writes[i].value >> 16) & 32'hFFF;
  return value;
endfunction

// ADMITTED in a cycle: compared in the cycle before, and held low in the
// completing cycle of a write over BCID_OFS and in the cycle after it.
function bit meet_admitted(int link, longint cycle_edge);
  foreach (meet_writes[i])
    if (meet_is_cfg(i, link) && (meet_writes[i].applied == cycle_edge || meet_writes[i].applied == cycle_edge - 1))
      return 1'b0;
  return meet_bofs_at(link, cycle_edge - 1, 0) == meet_trig_at(cycle_edge - 1);
endfunction

// FRAME CHECK
function void meet_check_frame(longint sof_edge, logic [22*64-1:0] bits);
  logic [63:0] tx0[11];
  logic [63:0] tx1[11];
  logic [127:0] used;
  logic [31:0] field;
  logic [15:0] word;
  longint strobe;
  longint crossing;
  longint read_fs;
  longint eof;
  longint bunch;
  longint sender[MAX_LINKS];
  bit bad_link[MAX_LINKS];
  int keys[$];
  int bcid;
  int count;
  int orbit;
  int trig;
  int link;
  int slot;
  int index;
  int mult;
  int want;
  bit expect_used;
  for (int w = 0; w < 11; w++) begin
    tx0[w] = bits[64*w+:64];
    tx1[w] = bits[64*(11+w)+:64];
  end
  strobe = sof_edge - tx_start;
  crossing = strobe / CYC;
  read_fs = sys_edge_fs(strobe) + T_SYS_FS;
  bcid = int'(tx0[8][11:0]);
  count = int'(tx0[8][16:12]);
  used = {tx1[2], tx1[1]};
  orbit = meet_orbit_at(strobe - 1);
  meet_frames++;
  if (count > 0) meet_with_cand++;
  if (strobe % CYC != 0)
    meet_error("timing", $sformatf("TX frame at edge %0d is not %0d cycles after a strobe", sof_edge, tx_start));
  if (int'(tx1[0][63:52]) != bcid)
    meet_error("layout", $sformatf("edge %0d: TX1 BCID %0d, TX0 BCID %0d", sof_edge, tx1[0][63:52], bcid));
  if (tx0[8][63:17] != 0 || tx0[9] != 0 || tx1[0][51:45] != 0 || (used >> nl) != 0)
    meet_error("layout", $sformatf("edge %0d: reserved TX bits set", sof_edge));
  for (int w = 3; w < 10; w++)
    if (tx1[w] != 0) meet_error("layout", $sformatf("edge %0d: TX1 word %0d not zero", sof_edge, w));

  // frames of the used links, written by the end of cycle 0 and at most eight
  // crossings before; labels stay below the orbit, so the sender is the latest
  // crossing up to the frame's own with that BCID
  for (int l = 0; l < nl; l++) begin
    bad_link[l] = 1'b0;
    if (!used[l]) continue;
    eof = lk_eof_fs[l][bcid];
    if (eof > read_fs || eof <= read_fs - 8 * XING_FS) begin
      meet_error("no_frame", $sformatf("edge %0d: link %0d used, no frame with BCID %0d in the 8 crossings before",
                                       sof_edge, l, bcid));
      bad_link[l] = 1'b1;
      continue;
    end
    if (!lk_clean[l][bcid]) meet_error("damaged", $sformatf("edge %0d: link %0d used with a damaged frame", sof_edge, l));
    bunch = eof - longint'(lk_phase[l]) * UI_FS - longint'((l < num_barrel) ? 4 : 6) * WORD_FS;
    if (bunch % XING_FS != 0) meet_error("tb", $sformatf("link %0d: frame end at %0d fs off the word grid", l, eof));
    bunch = bunch / XING_FS;
    sender[l] = bunch - longint'(pos_mod(int'(bunch) - bcid, orbit));
  end

  // every candidate from a used link, with the content of its frame of that BCID
  for (int p = 0; p < 16; p++) begin
    field = tx0[p/2][32*(p%2)+:32];
    if (p >= count) begin
      if (field != 0) meet_error("layout", $sformatf("edge %0d: position %0d beyond %0d not empty", sof_edge, p, count));
      continue;
    end
    index = int'(field[24:16]);
    link = (index < 2 * num_barrel) ? index / 2 : num_barrel + (index - 2 * num_barrel) / 4;
    slot = (index < 2 * num_barrel) ? index % 2 : (index - 2 * num_barrel) % 4;
    if (link >= nl || field[31:25] != 0) begin
      meet_error("layout", $sformatf("edge %0d: position %0d holds %08h", sof_edge, p, field));
    end else if (!used[link]) begin
      meet_error("not_used", $sformatf("edge %0d: candidate %0d of link %0d, which is not in the used-link map",
                                       sof_edge, index, link));
    end else if (!bad_link[link]) begin
      word = meet_cand_word(sender[link], link, slot);
      if (field[15:0] != word)
        meet_error("content", $sformatf("edge %0d: candidate %0d of link %0d is %04h, its frame of BCID %0d sent %04h",
                                        sof_edge, index, link, field[15:0], bcid, word));
    end
  end

  // whole selection and multiplicities from the frames of the used links
  for (int l = 0; l < nl; l++) begin
    if (!used[l] || bad_link[l]) continue;
    for (int s = 0; s < ((l < num_barrel) ? 2 : 4); s++) begin
      word = meet_cand_word(sender[l], l, s);
      index = (l < num_barrel) ? 2 * l + s : 2 * num_barrel + 4 * (l - num_barrel) + s;
      if (word[11:8] != 0) keys.push_back((int'(word[11:8]) << 10) | (1023 - index));
    end
  end
  for (int k = 1; k < 16; k++) begin
    mult = 0;
    foreach (keys[i]) if (keys[i] >> 10 >= k) mult++;
    if (mult > 7) mult = 7;
    if (int'(tx1[0][3*k-3+:3]) != mult)
      meet_error("multiplicity", $sformatf("edge %0d: multiplicity at pT %0d is %0d, expected %0d", sof_edge, k,
                                           tx1[0][3*k-3+:3], mult));
  end
  keys.rsort();
  if (count != ((keys.size() > 16) ? 16 : keys.size()))
    meet_error("selection", $sformatf("edge %0d: %0d candidates sent, %0d valid", sof_edge, count, keys.size()));
  for (int p = 0; p < 16 && p < keys.size(); p++) begin
    index = 1023 - (keys[p] & 1023);
    field = tx0[p/2][32*(p%2)+:32];
    if (int'(field[24:16]) != index || int'(field[11:8]) != keys[p] >> 10) begin
      meet_error("selection", $sformatf("edge %0d: position %0d holds candidate %0d pT %0d, expected %0d pT %0d",
                                        sof_edge, p, field[24:16], field[11:8], index, keys[p] >> 10));
      break;
    end
  end

  if (strobe < meet_exact_edge) return;
  meet_exact++;

  // BCID and used-link map from the register values of the admission sample
  trig = meet_trig_at(strobe - 2);
  want = pos_mod(int'(crossing % longint'(orbit)) - trig, orbit);
  if (bcid != want)
    meet_error("bcid", $sformatf("edge %0d: frame BCID %0d, expected %0d (TRIG_AGE %0d in cycle 9, ORBIT_LEN %0d)",
                                 sof_edge, bcid, want, trig, orbit));
  for (int l = 0; l < nl; l++) begin
    expect_used = meet_admitted(l, strobe - 1) && meet_age[l] == meet_bofs_at(l, strobe, 1);
    if (used[l] && !meet_admitted(l, strobe - 1))
      meet_error("not_admitted", $sformatf("edge %0d: link %0d used but not admitted (BCID_OFS %0d, TRIG_AGE %0d)",
                                           sof_edge, l, meet_bofs_at(l, strobe - 2, 0), trig));
    else if (strobe >= meet_unknown_from[l] && strobe <= meet_unknown_to[l]) continue;
    else if (used[l] != expect_used)
      meet_error("used_map", $sformatf("edge %0d: link %0d %s, expected %s", sof_edge, l, used[l] ? "used" : "not used",
                                       expect_used ? "used" : "not used"));
  end

  // writes that complete in this crossing or the two before; a TRIG_AGE write
  // after the admission sample and an ORBIT_LEN write after cycle 10 of the
  // crossing before land while the frame is in flight
  foreach (meet_writes[i]) begin
    if (meet_writes[i].applied / CYC < crossing - 2 || meet_writes[i].applied / CYC > crossing) continue;
    if (count > 0) meet_cover[meet_writes[i].kind][int'(meet_writes[i].applied%CYC)]++;
    if (meet_writes[i].kind == MEET_TRIG && meet_writes[i].applied > strobe - 2 && used != 0)
      meet_late[MEET_TRIG][int'(meet_writes[i].applied%CYC)]++;
    if (meet_writes[i].kind == MEET_ORBIT && meet_writes[i].applied > strobe - 1 && used != 0 &&
        crossing % longint'(orbit) < longint'(trig))
      meet_late[MEET_ORBIT][int'(meet_writes[i].applied%CYC)]++;
    if (meet_writes[i].kind == MEET_TRIG || meet_writes[i].kind == MEET_ORBIT) continue;
    if (meet_writes[i].applied / CYC != crossing - 1 || meet_writes[i].applied % CYC < 9) continue;
    link = meet_writes[i].link;
    if (used[link])
      meet_error("held_out", $sformatf("edge %0d: link %0d used after its BCID_OFS write completed in cycle %0d",
                                       sof_edge, link, meet_writes[i].applied % CYC));
    if (meet_age[link] == meet_bofs_at(link, strobe, 1) &&
        meet_bofs_at(link, meet_writes[i].applied - 1, 0) == trig)
      meet_held[meet_writes[i].kind][int'(meet_writes[i].applied%CYC)]++;
  end
endfunction

task meet_monitor();
  forever begin
    @(posedge vif.clk_sys);
    while (tx_kept_edge.size() > 0) meet_check_frame(tx_kept_edge.pop_front(), tx_kept_words.pop_front());
  end
endtask

// WRITES PLACED IN A CYCLE OF THE CROSSING
// A transfer whose setup phase is cycle n - 2 completes in cycle n.
task meet_write(input int kind, input int link, input logic [15:0] addr, input logic [31:0] data,
                input logic [3:0] strb, input int cycle);
  wait_cycle(pos_mod(cycle - 2, 11));
  meet_write_here(kind, link, addr, data, strb, cycle);
endtask

task meet_write_here(input int kind, input int link, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input int cycle);
  meet_write_t entry;
  bit slverr;
  reg_write_status(addr, data, strb, slverr);
  if (slverr) meet_error("tb", $sformatf("write %04h = %08h refused", addr, data));
  entry.applied = sys_edge - 1;
  entry.kind = kind;
  entry.link = link;
  entry.value = int'(data);
  if (int'(entry.applied % CYC) != cycle)
    meet_error("tb", $sformatf("write %04h completed in cycle %0d, not %0d", addr, entry.applied % CYC, cycle));
  meet_writes.push_back(entry);
endtask

task meet_write_cfg(input int kind, input int link, input logic [3:0] strb, input int cycle);
  logic [31:0] data;
  data = {4'h0, 12'(cfg_bofs[link]), 5'h0, 3'(cfg_offset[link]), 1'b0, 3'(cfg_delay[link]), 2'b00,
          cfg_auto[link], cfg_mask[link]};
  meet_write(kind, link, lnk_addr(link, LNK_CFG), data, strb, cycle);
endtask

// ADMITTED is sampled at the end of the first access cycle.
task meet_read_admitted(input int link);
  logic [31:0] status;
  bit want;
  read_status(link, status);
  want = meet_admitted(link, sys_edge - 2);
  meet_reads++;
  if (status[ST_ADMITTED] != want)
    meet_error("admitted", $sformatf("link %0d ADMITTED %0d in cycle %0d, expected %0d (BCID_OFS %0d, TRIG_AGE %0d)",
                                     link, status[ST_ADMITTED], (sys_edge - 2) % CYC, want,
                                     meet_bofs_at(link, sys_edge - 3, 0), meet_trig_at(sys_edge - 3)));
endtask

// Moves the read offset of a set of links and realigns them. Their used bit
// is not predicted from the write to 14 crossings after the pulse.
task meet_move(input linkset_t links, input int older, input int bofs);
  bit ok;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    meet_unknown_from[l] = sys_edge;
    meet_unknown_to[l] = 64'h7FFF_FFFF_FFFF_FFFF;
    cfg_offset[l] = pos_mod(meet_offset0[l] - older, 8);
    cfg_bofs[l] = bofs;
    meet_write_cfg(MEET_SETUP, l, 4'hF, 1 + tb_rand(10));
  end
  align_links(links);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    meet_unknown_to[l] = last_pulse_strobe + 14 * CYC;
    meet_age[l] = meet_trig0 + older;
  end
  wait_up(links, 40, ok);
  if (!ok) tb_error("moved links not up again");
  while (sys_edge < last_pulse_strobe + 15 * CYC) @(posedge vif.clk_sys);
endtask

task meet_expect_clean(input string where);
  linkset_t flagged;
  logic [31:0] data;
  read_linkset(REG_LINK_FLAGGED, flagged);
  reg_read(REG_STICKY, data);
  for (int l = 0; l < nl; l++) if (flagged[l]) expect_flags(l, 4'h0, 4'hF, where);
  if (data[1:0] != 0) tb_error($sformatf("%s: STICKY reads %0h", where, data[1:0]));
endtask

task test_cfg_meet();
  int age;
  longint wrap;
  int link;
  int empty;
  linkset_t moved;
  int eligible[$];
  int moved_list[$];
  int kept_list[$];
  meet_orbit0 = 32;
  meet_exact_edge = 64'h7FFF_FFFF_FFFF_FFFF;
  tx_keep = 1'b1;
  fork
    meet_monitor();
  join_none

  // Target mode with every label 0 gives every link one frame age, so the
  // link model can change its orbit length at one sender crossing for all links.
  random_phases(1'b1);
  bring_up(32, 0, tb_rand(11), 0, 1'b0);
  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  cal_read_scan(all_links());
  check_cal_done(all_links(), "read scan");
  age = max_age(all_links()) + 1;
  for (int l = 0; l < nl; l++) if (age > cal_age_old[l] - 1) age = max_age(all_links());
  if (age < 2 || age > 12) tb_error($sformatf("target age %0d outside 2 to 12", age));
  cal_target(all_links(), age);
  check_cal_done(all_links(), "target mode");
  cal_report(all_links());
  go_operational(all_links(), age, '0);
  if (cand_mode != MODE_MIX) tb_error("candidate mode is not MODE_MIX");
  for (int l = 0; l < nl; l++) if (lk_label[l] != 0) tb_error($sformatf("link %0d label %0d", l, lk_label[l]));

  // exact prediction from here on
  meet_trig0 = age;
  for (int l = 0; l < nl; l++) begin
    meet_bofs0[l] = cfg_bofs[l];
    meet_offset0[l] = cfg_offset[l];
    meet_age[l] = age;
    meet_unknown_from[l] = -1;
    meet_unknown_to[l] = -1;
    if (cfg_bofs[l] != age) tb_error($sformatf("link %0d BCID_OFS %0d after alignment", l, cfg_bofs[l]));
  end
  meet_exact_edge = (sys_edge / CYC + 2) * CYC;
  meet_step = "before";
  run_checked(20);

  // six links read one crossing older, inside their window, and are admitted
  // only at TRIG_AGE + 1
  log_point("links one crossing older");
  meet_step = "setup";
  for (int l = 0; l < nl; l++) if (age + 1 <= cal_age_old[l] - 1) eligible.push_back(l);
  if (eligible.size() < 3) tb_error($sformatf("only %0d links can read one crossing older", eligible.size()));
  moved = '0;
  for (int i = 0; i < 6 && i < eligible.size(); i++) begin
    link = eligible[(2 * i + 1) * eligible.size() / 12];
    if (!moved[link]) moved_list.push_back(link);
    moved[link] = 1'b1;
  end
  for (int l = 0; l < nl; l++) if (!moved[l]) kept_list.push_back(l);
  meet_move(moved, 1, age + 1);
  clear_flags(all_links());

  // TRIG_AGE to the age of the moved links and back, completing in every cycle
  log_point("TRIG_AGE writes");
  meet_step = "TRIG_AGE";
  for (int k = 0; k < 11; k++) begin
    for (int pass = 0; pass < 2; pass++) begin
      reg_trig_age = (pass == 0) ? age + 1 : age;
      meet_write(MEET_TRIG, 0, REG_TRIG_AGE, 32'(reg_trig_age), 4'hF, k);
      meet_read_admitted(moved_list[k%moved_list.size()]);
      meet_read_admitted(kept_list[k%kept_list.size()]);
      wait_xings(2);
    end
  end
  wait_xings(3);
  meet_expect_clean("TRIG_AGE writes");

  // BCID_OFS of one moved link set to the age of its frames and back, and the
  // BCID_OFS of a kept link written with its own value, completing in every cycle
  log_point("BCID_OFS writes");
  meet_step = "BCID_OFS";
  foreach (moved_list[i]) begin
    cfg_bofs[moved_list[i]] = age;
    meet_write_cfg(MEET_SETUP, moved_list[i], 4'hC, 1 + tb_rand(8));
  end
  wait_xings(2);
  for (int k = 0; k < 11; k++) begin
    link = moved_list[k%moved_list.size()];
    for (int pass = 0; pass < 2; pass++) begin
      cfg_bofs[link] = (pass == 0) ? age + 1 : age;
      meet_write_cfg(MEET_OFS, link, (k % 2 == 0) ? 4'hF : 4'hC, k);
      meet_read_admitted(link);
      wait_xings(2);
    end
    link = kept_list[(3*k)%kept_list.size()];
    meet_write_cfg(MEET_SAME, link, (k % 2 == 0) ? 4'h4 : 4'h8, k);
    meet_read_admitted(link);
    wait_xings(2);
  end

  log_point("links back to the target age");
  meet_step = "setup";
  meet_move(moved, 0, age);
  clear_flags(all_links());
  wait_xings(2);

  // ORBIT_LEN from 32 to 16 and back, completing in every cycle of the crossing
  // that starts an orbit under both lengths. That crossing is still checked and
  // labelled with the old length, the next ones with the new, so the link model
  // takes the new length from the frames that the next crossing reads.
  log_point("ORBIT_LEN writes");
  meet_step = "ORBIT_LEN";
  for (int k = 0; k < 11; k++) begin
    for (int pass = 0; pass < 2; pass++) begin
      wrap = (sys_edge / CYC + longint'(age) + 2 + 31) / 32 * 32;
      wait_until_fs((8 * (wrap - longint'(age)) + 7) * WORD_FS + UI_FS / 2);
      orbit_len = (pass == 0) ? 16 : 32;
      while (sys_edge < wrap * CYC + longint'(k) - 2) @(posedge vif.clk_sys);
      meet_write_here(MEET_ORBIT, 0, REG_ORBIT_LEN, 32'(orbit_len), 4'hF, k);
      reg_orbit = orbit_len;
      if ((sys_edge - 1) / CYC != wrap) tb_error($sformatf("ORBIT_LEN write left crossing %0d", wrap));
    end
  end
  wait_xings(4);
  meet_expect_clean("ORBIT_LEN writes");

  log_point("after the writes");
  meet_step = "after";
  run_checked(20);
  wait_xings(4);

  // cover
  empty = 0;
  for (int k = 0; k < 11; k++) begin
    $display("map: meet cycle %2d: frames with candidates near TRIG_AGE %0d BCID_OFS %0d same %0d ORBIT_LEN %0d writes, labels in flight %0d %0d, held out %0d %0d",
             k, meet_cover[MEET_TRIG][k], meet_cover[MEET_OFS][k], meet_cover[MEET_SAME][k],
             meet_cover[MEET_ORBIT][k], meet_late[MEET_TRIG][k], meet_late[MEET_ORBIT][k], meet_held[MEET_OFS][k],
             meet_held[MEET_SAME][k]);
    for (int kind = 0; kind < 4; kind++) if (meet_cover[kind][k] == 0) empty++;
    if (meet_late[MEET_TRIG][k] == 0 || meet_late[MEET_ORBIT][k] == 0) empty++;
    if (k >= 9 && (meet_held[MEET_OFS][k] == 0 || meet_held[MEET_SAME][k] == 0)) empty++;
  end
  $display("map: meet %0d TX frames checked, %0d with candidates, %0d against the register history, %0d ADMITTED reads",
           meet_frames, meet_with_cand, meet_exact, meet_reads);
  if (empty > 0) tb_error($sformatf("%0d cover cells of the write sweep are empty", empty));
  foreach (meet_fails[key]) $display("map: meet %0d errors at %s", meet_fails[key], key);
  if (meet_errors > 0) $display("ERROR: %0d frame, ADMITTED and placement errors in all", meet_errors);
endtask

`include "smp_tb_l1.svh"

// ACCESS IN THE FIRST CYCLE AFTER A SYSTEM RESET
// A register is written in the first cycle after one release and read in the first cycle after
// the next, where it must read its reset value again. A read of the spy memory window has two wait
// states, and the window keeps its contents through the reset.
task first_access(input string region, input logic [15:0] addr, input logic [31:0] value,
                  input logic [31:0] reset_value, input logic [31:0] read_mask = 32'hFFFF_FFFF);
  logic [31:0] data;
  logic [31:0] expected;
  longint setup;
  int waits;
  bit slverr;
  bit write;
  for (int round = 0; round < 2; round++) begin
    write = round == 0;
    waits = (!write && addr >= SPY_MEM_BASE) ? 2 : 1;
    log_point($sformatf("system reset, %s %s %04h in the first cycle after the release", region,
                        write ? "write" : "read", addr));
    sys_reset_assert();
    wait_xings(2);
    sys_reset_release();
    setup = sys_edge;
    if (write) reg_write_status(addr, value, 4'hF, slverr);
    else apb_xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (sys_edge - setup != longint'(waits) + 2)
      tb_error($sformatf("%s %04h in the first cycle after the release took %0d wait states, expected %0d", region,
                         addr, sys_edge - setup - 2, waits));
    if (slverr) tb_error($sformatf("%s %s %04h in the first cycle after the release refused", region,
                                   write ? "write" : "read", addr));
    if (write) reg_read(addr, data);
    expected = write ? value & read_mask : reset_value;
    if (data != expected)
      tb_error($sformatf("%s %04h reads %08h after a %s in the first cycle after the release, expected %08h",
                         region, addr, data, write ? "write" : "read", expected));
  end
endtask

// One register of each region of the map. WR_DELAY keeps its reset value 4, because a change
// is refused while the auto-realign request of a locked link waits for the first BCR.
task test_first_access();
  int age;
  random_phases(1'b0);
  bring_up(16, 0, 0, 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  wait_xings(8);
  log_check(1'b0);

  first_access("global", REG_ISO_PT_MIN, 32'h0000_0009, 32'h0);
  first_access("link", lnk_addr(nl - 1, LNK_CFG), 32'h0003_0543, 32'h0000_0542);
  first_access("calibration", REG_CAL_SEL, 32'h0000_0005, 32'h0);
  first_access("level-1", REG_L1_CFG, 32'h0000_237F, L1_CFG_RESET);
  first_access("overlap", OVL_BASE + 16'd4, 32'h0001_2112, 32'h0);
  first_access("isolation", ISO_BASE + 16'd4, 32'h0001_0A0B, 32'h0);
  first_access("isolation", ISO_SELF_BASE + 16'd4, 32'h0001_0C0D, 32'h0);
  first_access("cross-chip", xch_addr(1'b1, 1, 3, 1), 32'(xch_entry('h33, 1'b1)), 32'h0);
  first_access("rate", REG_RATE_CFG, 32'h0003_0500, RATE_CFG_RESET);
  first_access("spy", REG_SPY_CFG, 32'(spy_cfg(spy_groups() - 1, 1'b1, 1'b0, 1'b0, 1'b1, 5)), 32'h0);
  first_access("spy window", spy_flags_addr(17), 32'hA5C3_96E1, 32'h05C3_96E1, 32'h0FFF_FFFF);
endtask

// DISPATCH
task run_test(input string name);
  case (name)
    "e2e": test_e2e(500, MODE_MIX, 1'b1);
    "e2e_large": test_e2e(150, MODE_DENSE, 1'b0);
    "sweep": test_sweep();
    "phyreset": test_phyreset(20);
    "corner": test_corner();
    "errors": test_errors();
    "resets": test_resets();
    "stopclk": test_stopclk();
    "admit": test_admit();
    "calerr": test_calerr();
    "cfg_meet": test_cfg_meet();
    "meet_link": test_meet_link();
    "meet_link_cal": test_meet_link_cal();
    "cal_sweep": test_cal_sweep();
    "cal_phyreset": test_cal_phyreset(20);
    "cal_corner": test_cal_corner();
    "cal_errors": test_cal_errors();
    "cal_large": test_cal_large();
    "meta_phyreset": test_meta_phyreset(20, 1'b0);
    "meta_pulse_path": test_meta_phyreset(20, 1'b1);
    "meta_corner": test_meta_corner();
    "cal_errors_large": test_cal_errors_large();
    "cal_corner_large": test_cal_corner_large();
    "cal_admission": test_cal_admission();
    "cal_wait": test_cal_wait();
    "cal_wrap": test_cal_wrap();
    "l1": test_l1(100);
    "l1_full": test_l1_full();
    "l1_reset": test_l1_reset();
    "l1_regs": test_l1_regs();
    "l1_large": test_l1(25);
    "l1_ovf": test_l1_ovf();
    "l1_rate": test_l1_rate(150);
    "l1_ecc_inj": test_l1_ecc_inj();
    "l1_ecc_upset": test_l1_ecc_upset();
    "l1_ecc_reset": test_l1_ecc_reset();
    "l1_ecc_sat": test_l1_ecc_sat(1'b0);
    "l1_ecc_sat_both": test_l1_ecc_sat(1'b1);
    "prbs": test_prbs(16);
    "prbs_large": test_prbs(8);
    "iso": test_iso(1'b0);
    "iso_large": test_iso(1'b1);
    "xchg_ring": test_xchg_ring(4, 150);
    "xchg_cases": test_xchg_cases();
    "xchg_large": test_xchg_large(100);
    "meet_bcload": test_meet_bcload(0);
    "meet_bcload_mid": test_meet_bcload(6);
    "meet_lockloss": test_meet_lockloss();
    "meet_release": test_meet_release();
    "recal": test_recal();
    "recal_down": test_recal_down();
    "recal_sweep": test_recal_sweep();
    "first_access": test_first_access();
    "sysreset_flags": test_sysreset_flags();
    "count_hold": test_count_hold();
    "rate": test_rate();
    "rate_ring": test_rate_ring();
    "rate_meet": test_rate_meet();
    "rate_snap": test_rate_snap();
    "rate_bcr": test_rate_bcr();
    "rate_idle": test_rate_idle();
    "rate_reset": test_rate_reset();
    "rate_full": test_rate_full();
    "spy_snap": test_spy_snap();
    "spy_play": test_spy_play();
    "spy_play_links": test_spy_play_links();
    "spy_ring": test_spy_ring(60);
    "spy_reset": test_spy_reset();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
