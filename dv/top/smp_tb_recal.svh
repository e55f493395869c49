// RECALIBRATION IN OPERATION
// Every link runs in the trigger at one TRIG_AGE after the software procedure, with L1As and
// the readout going, while the engine recalibrates one link at a time in target mode.
localparam int CAL_LAST_RESTORED = 24;

int recal_target;  // the running TRIG_AGE
linkset_t recal_running;  // links that must stay in the used-link map
linkset_t recal_played;  // links of a played group, whose use the pattern sets
int recal_polls;  // CAL_STATUS polls of the run
int recal_out;  // polls that saw the link under calibration and out of the map
int recal_misses;  // polls that found another running link out of the map
int recal_runs;
longint recal_worst_xings;
bit recal_held;  // the link is held in reset through the run, so every step is invalid

// PLACEMENT OF THE ONE-WORD CASES
// Frame age of the slot read at the settings of a link on a phase, and whether the next frame
// of that slot starts before the last slice has taken its keys (cycle 4).
function int recal_slot_age(int link, int phase, int delay, int offset, output bit unsafe);
  int keep;
  int frames;
  int position;
  longint read_fs;
  bit overlap;
  keep = lk_phase[link];
  lk_phase[link] = phase;
  frames = predict_slot_age(link, delay, offset, 1'b0, overlap, position);
  read_fs = 16 * XING_FS + 5 * T_SYS_FS;
  unsafe = overlap || slot_write_fs(link, 64'd24 - longint'(frames), 0) <= read_fs;
  lk_phase[link] = keep;
  return frames;
endfunction

// A phase on which a link set to the young edge of its usable window (or to the old edge) still
// runs on its settings after the PHY moves one word later (or earlier), while a scan on the moved
// phase no longer contains that age. Ages are taken relative to the current label.
function bit recal_phase_fits(int link, int phase, bit late);
  int keep;
  int target;
  int delay;
  int offset;
  int frames;
  int moved;
  bit unsafe;
  bit fits;
  keep = lk_phase[link];
  fits = 1'b0;
  lk_phase[link] = phase;
  predict_engine(link, 0, 0);
  if (!pulse_edge_open(link) && pre_result[link][0] == RES_DONE &&
      pos_mod(pre_age_old[link][0] - pre_age_min[link][0], reg_orbit) >= 1) begin
    target = late ? pre_age_min[link][0] : pos_mod(pre_age_old[link][0] - 1, reg_orbit);
    predict_engine(link, 1, target);
    delay = pre_delay[link][0];
    offset = pre_offset[link][0];
    if (pre_result[link][0] == RES_DONE) begin
      frames = recal_slot_age(link, phase, delay, offset, unsafe);
      moved = recal_slot_age(link, phase + (late ? UI_PER_WORD : -UI_PER_WORD), delay, offset, unsafe);
      lk_phase[link] = phase + (late ? UI_PER_WORD : -UI_PER_WORD);
      predict_engine(link, 1, target);
      fits = !unsafe && moved == frames && pre_result[link][0] == RES_TARGET_OUTSIDE;
    end
  end
  lk_phase[link] = keep;
  return fits;
endfunction

// First phase from a random start that fits, or -1.
function int recal_find_phase(int link, bit late);
  int start;
  int phase;
  start = tb_rand(UI_PER_XING);
  for (int i = 0; i < UI_PER_XING; i++) begin
    phase = pos_mod(start + i, UI_PER_XING);
    if (recal_phase_fits(link, phase, late)) return phase;
  end
  return -1;
endfunction

// Moves the label of a link so that TRIG_AGE sits at the young or old edge of its usable window.
function void recal_shift_label(int link, int target, bit late);
  predict_engine(link, 0, 0);
  if (late) lk_label[link] += target - pre_age_min[link][0];
  else lk_label[link] += target - pos_mod(pre_age_old[link][0] - 1, reg_orbit);
  lk_label[link] = pos_mod(lk_label[link], reg_orbit);
endfunction

// BRING-UP
// Software procedure on every link, target mode at a common age, then traffic, L1As and the
// readout with every crossing and record checked by the model.
task recal_bring_up(input int late_link, input int early_link);
  linkset_t normal;
  int moved[2];
  int phase;
  string way;
  bit ok;
  random_phases(1'b1);
  for (int l = 0; l < nl; l++) if (pulse_edge_open(l)) lk_phase[l] += 2;
  moved = '{late_link, early_link};
  foreach (moved[i]) begin
    if (moved[i] < 0) continue;
    way = (i == 0) ? "later" : "earlier";
    phase = recal_find_phase(moved[i], i == 0);
    if (phase < 0)
      tb_error($sformatf("link %0d: no phase leaves TRIG_AGE outside its window one word %s", moved[i], way));
    else lk_phase[moved[i]] = phase;
    $display("recal: link %0d %s phase %0d, PHY to move one word %s", moved[i], link_kind(moved[i]), phase, way);
  end
  bring_up(16, 0, 0, 0, 1'b1);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);

  normal = all_links();
  if (late_link >= 0) normal[late_link] = 1'b0;
  if (early_link >= 0) normal[early_link] = 1'b0;
  recal_target = eng_target(normal);
  if (late_link >= 0) recal_shift_label(late_link, recal_target, 1'b1);
  if (early_link >= 0) recal_shift_label(early_link, recal_target, 1'b0);
  for (int l = 0; l < nl; l++) phase_cal[l] = lk_phase[l];

  log_point("software procedure");
  eng_cross_check(all_links(), "software procedure");
  cal_target(all_links(), recal_target);
  check_cal_done(all_links(), "target mode");
  cal_report(all_links());
  go_operational(all_links(), recal_target, '0);
  recal_running = all_links();
  $display("recal: %0d links in the trigger at TRIG_AGE %0d", nl, recal_target);

  // records made before the check starts are not predicted
  log_point("traffic");
  log_check(1'b1);
  wait_xings(132);
  l1_wait_filled();
  l1_config(64, 2, 6);
  l1_traffic(16384, 1000, 300, 60000, 0);
  l1_quiet = 1'b0;
  wait_xings(20);
  wait_up(all_links(), 4, ok);
  if (!ok) tb_error("links not up before the first recalibration");
endtask

// ONE RUN
// Polls CAL_STATUS and the link's LNK_STATUS once per crossing until BUSY clears. The link must
// be out of the map in write-side steps, and every other running link in it at every poll.
task recal_watch(input int link, input string where);
  logic [31:0] status;
  logic [31:0] data;
  longint limit;
  longint bound;
  int step;
  recal_polls = 0;
  recal_out = 0;
  recal_misses = 0;
  bound = eng_bound_xings(single(link));
  limit = eng_start_edge + (bound + 50) * CYC;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0] || sys_edge > limit) break;
    eng_busy_edge = sys_edge;
    recal_polls++;
    step = int'(status[19:16]);
    if (int'(status[14:8]) == link) begin
      read_status(link, data);
      if (step >= 1 && step <= 7) begin
        if (data[ST_ADMITTED]) tb_error($sformatf("%s: link %0d in step %0d reads ADMITTED", where, link, step));
        if (recal_played[link]) recal_out++;
        else if (tx_last_map[link])
          tb_error($sformatf("%s: link %0d in step %0d is in the used-link map", where, link, step));
        else recal_out++;
      end
    end
    for (int l = 0; l < nl; l++) begin
      if (l == link || !recal_running[l] || recal_played[l] || tx_last_map[l]) continue;
      recal_misses++;
      if (recal_misses <= 3)
        tb_error($sformatf("%s: link %0d left the used-link map while link %0d was recalibrated", where, l, link));
    end
    wait_xings(1);
  end
  if (recal_out == 0 && !recal_held)
    tb_error($sformatf("%s: link %0d never seen out of the map in a write-side step", where, link));
  if ((eng_busy_edge - eng_start_edge) / CYC > recal_worst_xings)
    recal_worst_xings = (eng_busy_edge - eng_start_edge) / CYC;
  if (eng_busy_edge - eng_start_edge > bound * CYC)
    tb_error($sformatf("%s: BUSY still set %0d crossings after START, bound %0d", where,
                       (eng_busy_edge - eng_start_edge) / CYC, bound));
  else if (sys_edge > limit) tb_error($sformatf("%s: BUSY never cleared", where));
endtask

// LNK_CFG after the run: the result table on DONE, the copy on a restore, else as in release 1.0.
function void recal_expect_cfg(int link, int code, bit restored, output logic [31:0] want,
                               output logic [31:0] care);
  care = 32'h0FFF_0773;
  if (code == RES_DONE) begin
    want = {4'h0, 12'(pre_bofs[link][0]), 5'h0, 3'(pre_offset[link][0]), 1'b0, 3'(pre_delay[link][0]), 2'b00,
            cfg_auto[link], 1'b0};
  end else if (restored) begin
    want = {4'h0, 12'(cfg_bofs[link]), 5'h0, 3'(cfg_offset[link]), 1'b0, 3'(cfg_delay[link]), 2'b00,
            cfg_auto[link], cfg_mask[link]};
  end else begin
    want = {4'h0, 12'h0, 5'h0, 3'(pre_offset_last[link][0]), 1'b0, 3'(pre_delay[link][0]), 2'b00,
            cfg_auto[link], 1'b1};
    care[27:16] = '0;
    if (recal_held) begin
      want[6:4] = 3'd0;
      want[10:8] = 3'd4;
    end
  end
endfunction

// Result, LNK_CFG, CAL_LAST with RESTORED, CAL_AGES and CAL_STICKY against the prediction of the
// Calibration section for the link on its present phase.
task recal_check(input int link, input int code, input bit restored, input string where);
  logic [31:0] data;
  logic [31:0] want;
  logic [31:0] care;
  predict_engine(link, 1, reg_trig_age);

  // a link that fails in step 0 leaves border, map and ages 0
  if (recal_held) begin
    pre_border[link][0] = 0;
    pre_map[link][0] = 0;
    pre_age_min[link][0] = 0;
    pre_age_old[link][0] = 0;
  end else if (pre_result[link][0] != code)
    tb_error($sformatf("%s: link %0d phase %0d: prediction %s, the case needs %s", where, link, lk_phase[link],
                       res_name(pre_result[link][0]), res_name(code)));
  reg_read(REG_CAL_RESULT + 16'(4 * link), data);
  if (int'(data[2:0]) != code)
    tb_error($sformatf("%s: link %0d phase %0d: CAL_RESULT %s, expected %s", where, link, lk_phase[link],
                       res_name(int'(data[2:0])), res_name(code)));
  recal_expect_cfg(link, code, restored, want, care);
  log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), link, want, care));
  reg_read(lnk_addr(link, LNK_CFG), data);
  if (((data ^ want) & care) != 0)
    tb_error($sformatf("%s: link %0d: LNK_CFG %08h, expected %08h on bits %08h", where, link, data, want, care));
  $display("recal: %s: link %0d %s phase %0d: %s, LNK_CFG %08h (WR_DELAY %0d, RD_OFFSET %0d, BCID_OFS %0d, MASK %0d), ages %0d..%0d, c %0d",
           where, link, link_kind(link), lk_phase[link], res_name(code), data, data[6:4], data[10:8], data[27:16],
           data[0], pre_age_min[link][0], pre_age_old[link][0], pre_border[link][0]);
  cfg_mask[link] = data[0];
  cfg_delay[link] = int'(data[6:4]);
  cfg_offset[link] = int'(data[10:8]);
  cfg_bofs[link] = int'(data[27:16]);

  reg_read(REG_CAL_LAST, data);
  if (int'(data[6:0]) != link || int'(data[10:8]) != code || data[CAL_LAST_RESTORED] != restored)
    tb_error($sformatf("%s: CAL_LAST %08h, expected link %0d result %s RESTORED %0d", where, data, link,
                       res_name(code), restored));
  if (int'(data[14:12]) != pre_border[link][0] || int'(data[23:16]) != pre_map[link][0])
    tb_error($sformatf("%s: CAL_LAST %08h, expected border %0d and scan map %02h of the run", where, data,
                       pre_border[link][0], pre_map[link][0]));
  reg_read(REG_CAL_AGES, data);
  if (int'(data[11:0]) != pre_age_min[link][0] || int'(data[27:16]) != pre_age_old[link][0])
    tb_error($sformatf("%s: CAL_AGES %08h, expected age_min %0d and age_old %0d of the run", where, data,
                       pre_age_min[link][0], pre_age_old[link][0]));
  reg_read(REG_CAL_STICKY, data);
  if (data[1:0] != {code != RES_DONE, 1'b1})
    tb_error($sformatf("%s: CAL_STICKY %0b, expected DONE 1 and FAILED %0d", where, data[1:0], code != RES_DONE));
  reg_read(REG_CAL_STATUS, data);
  if (data[0]) tb_error($sformatf("%s: BUSY set after the run", where));
endtask

// Every other link keeps its LNK_CFG and raised no flag.
task recal_check_others(input int link, input string where);
  linkset_t flagged;
  logic [31:0] data;
  logic [31:0] want;
  logic [3:0] flags;
  read_linkset(REG_LINK_FLAGGED, flagged);
  for (int l = 0; l < nl; l++) begin
    if (l == link) continue;
    want = {4'h0, 12'(cfg_bofs[l]), 5'h0, 3'(cfg_offset[l]), 1'b0, 3'(cfg_delay[l]), 2'b00, cfg_auto[l],
            cfg_mask[l]};
    reg_read(lnk_addr(l, LNK_CFG), data);
    if (data != want) tb_error($sformatf("%s: link %0d: LNK_CFG %08h, was %08h", where, l, data, want));
    if (flagged[l] && recal_running[l]) begin
      read_sticky(l, flags);
      tb_error($sformatf("%s: link %0d: LNK_STICKY %04b after the run", where, l, flags));
    end
  end
endtask

// Recalibrates one link in target mode at the running TRIG_AGE, as the specification tells
// software to, and checks the link back in the trigger (or out, for a failure that keeps MASK).
// The result is read settle crossings after the engine ends, so that a run can see the link back
// in the trigger before its calcfg record.
task recal_run(input int link, input int code, input bit restored, input string where, input int settle = 0);
  logic [31:0] data;
  bit back;
  bit ok;
  log_point($sformatf("recalibration %s link %0d", where, link));
  eng_start(single(link), 1);
  recal_watch(link, where);
  wait_xings(settle);
  recal_check(link, code, restored, where);
  recal_check_others(link, where);
  clear_flags(single(link));
  reg_write(REG_CAL_STICKY, 32'h3);
  back = code == RES_DONE || restored;
  if (recal_held) begin
    lk_rst_edges[link] = 1;
    lk_rst_req[link]++;
    wait_up(single(link), 60, ok);
    if (!ok) tb_error($sformatf("%s: link %0d not up after its reset", where, link));
    wait_xings(4);
    log_dc(link, 1'b0);
    clear_flags(single(link));
    recal_held = 1'b0;
  end
  wait_xings(6);
  read_status(link, data);
  if (data[ST_ADMITTED] != back || (tx_last_map[link] != back && !recal_played[link]))
    tb_error($sformatf("%s: link %0d after the run: ADMITTED %0d, used %0d, expected %0d", where, link,
                       data[ST_ADMITTED], tx_last_map[link], back));

  // later runs judge the link as it is, so that one failure is reported once
  recal_running[link] = data[ST_ADMITTED] && tx_last_map[link];
  $display("recal: %s: link %0d %s in %0d polls, out of the map in %0d, other links missing in %0d, back %0d",
           where, link, res_name(code), recal_polls, recal_out, recal_misses, back);
  recal_runs++;
endtask

// PHY MOVED ONE WORD, AUTO-REALIGN
task recal_phy_move(input int link, input int words);
  bit ok;
  log_point($sformatf("PHY of link %0d moved %0d word", link, words));
  log_dc(link, 1'b1);
  phy_reset(link, phase_cal[link] + UI_PER_WORD * words, 20 + tb_rand(200), tb_rand(17));
  wait_xings(2);
  wait_up(single(link), 60, ok);
  if (!ok) tb_error($sformatf("link %0d not up after its PHY moved", link));
  wait_xings(4);
  log_dc(link, 1'b0);
  wait_xings(4);
  expect_flags(link, 4'h0, 4'h3, $sformatf("link %0d after auto-realign", link));
  if (!tx_last_map[link]) tb_error($sformatf("link %0d not in the used-link map after auto-realign", link));
  clear_flags(single(link));
endtask

// THE TESTS
task test_recal();
  int done_link;
  int late_link;
  int early_link;
  if (nl > 32) begin
    done_link = 45;
    late_link = 77;
    early_link = 20;
  end else begin
    done_link = 13;
    late_link = 19;
    early_link = 4;
  end
  recal_bring_up(late_link, early_link);

  recal_run(done_link, RES_DONE, 1'b0, "in operation");

  // one word later: the border moves and the minimum-latency age passes TRIG_AGE
  recal_phy_move(late_link, 1);
  recal_run(late_link, RES_TARGET_OUTSIDE, 1'b1, "PHY one word late");

  // one word earlier: the old edge of the window moves below TRIG_AGE
  recal_phy_move(early_link, -1);
  recal_run(early_link, RES_TARGET_OUTSIDE, 1'b1, "PHY one word early");

  // not admitted at take-up: fails as in release 1.0 and stays out
  checks_off();
  cfg_mask[late_link] = 1'b1;
  lnk_cfg_apply(late_link);
  recal_running[late_link] = 1'b0;
  wait_xings(4);
  log_check(1'b1);
  recal_run(late_link, RES_TARGET_OUTSIDE, 1'b0, "masked at take-up");

  wait_xings(20);
  l1_drain(120);
  log_check(1'b0);
  $display("recal: %0d runs, longest %0d crossings, bound %0d", recal_runs, recal_worst_xings,
           eng_bound_xings(single(0)));
endtask

// A link held in reset is admitted by its registers but not up when the engine takes it up, so it
// is not in use. Every step is invalid while BCRs come, so it ends LINK_ERRORS in step 0 with MASK
// set, and comes back only through the next run after its reset ends.
task test_recal_down();
  int link;
  link = (nl > 32) ? 60 : 10;
  recal_bring_up(-1, -1);
  log_point($sformatf("link %0d held in reset", link));
  log_dc(link, 1'b1);
  lk_rst_edges[link] = 1_000_000;
  lk_rst_req[link]++;
  recal_running[link] = 1'b0;
  wait_xings(4);
  recal_held = 1'b1;
  recal_run(link, RES_LINK_ERRORS, 1'b0, "held in reset");
  recal_run(link, RES_DONE, 1'b0, "after its reset");
  wait_xings(20);
  l1_drain(120);
  log_check(1'b0);
endtask

// Each link in turn, or the batch given by +recal_first and +recal_count.
task test_recal_sweep();
  int first;
  int count;
  first = 0;
  count = nl;
  void'($value$plusargs("recal_first=%d", first));
  void'($value$plusargs("recal_count=%d", count));
  recal_bring_up(-1, -1);
  for (int l = first; l < nl && l < first + count; l++) recal_run(l, RES_DONE, 1'b0, "sweep");
  wait_xings(20);
  l1_drain(120);
  log_check(1'b0);
  $display("recal: %0d runs from link %0d, longest %0d crossings, bound %0d", recal_runs, first, recal_worst_xings,
           eng_bound_xings(single(0)));
endtask
