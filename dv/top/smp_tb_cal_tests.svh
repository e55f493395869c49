// CALIBRATION ENGINE REGISTERS
localparam logic [15:0] REG_CAL_CFG = 16'h2000;
localparam logic [15:0] REG_CAL_CMD = 16'h2004;
localparam logic [15:0] REG_CAL_STATUS = 16'h2008;
localparam logic [15:0] REG_CAL_STICKY = 16'h200C;
localparam logic [15:0] REG_CAL_SEL = 16'h2010;
localparam logic [15:0] REG_CAL_LAST = 16'h2020;
localparam logic [15:0] REG_CAL_AGES = 16'h2024;
localparam logic [15:0] REG_CAL_RESULT = 16'h2100;
localparam logic [31:0] CAL_CFG_RESET = 32'h0003_1000;

int eng_common_age = 4;  // minimum-latency age that the labels give every link
int eng_observe = 2;
int eng_retries = 3;
longint eng_start_edge;
longint eng_busy_edge;  // last edge at which BUSY read 1
int eng_runs;
int eng_overruns;
int eng_expect[MAX_LINKS];  // forced result code, or -1 for the prediction
int eng_expect_delay[MAX_LINKS];  // WR_DELAY of the last step of a failed link, or -1
int eng_expect_offset[MAX_LINKS];  // RD_OFFSET of a failed link, or -1 for 4
int eng_result[MAX_LINKS];
bit eng_in_use[MAX_LINKS];  // up and admitted at START
logic [31:0] eng_copy[MAX_LINKS];  // LNK_CFG at START
int eng_last_link;
string eng_map_row[MAX_LINKS];

function int count_links(linkset_t links);
  int n;
  n = 0;
  for (int l = 0; l < nl; l++) if (links[l]) n++;
  return n;
endfunction

// Time bound of a run in crossings, from the Time bound section of the
// specification: N * (17 * (R + 1) * S + 17) + 2, the last 17 crossings of a
// link for the restore pulse.
function longint eng_bound_xings(linkset_t links);
  longint step;
  step = longint'(reg_orbit) + longint'(eng_observe) + 20;
  return longint'(count_links(links)) * (17 * (longint'(eng_retries) + 1) * step + 17) + 2;
endfunction

function logic [31:0] eng_cfg_word(int mode);
  return {12'h0, 4'(eng_retries), 8'(eng_observe), 7'h0, 1'(mode)};
endfunction

// Labels that give every link the same minimum-latency age.
function void eng_set_labels(linkset_t links, int age);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    lk_label[l] = pos_mod(age - reg_bc_load - predict_min_frames(l, 1'b0), reg_orbit);
  end
endfunction

// START AND WAIT
task eng_start(input linkset_t links, input int mode);
  logic [31:0] word;
  // UP read just before START stands for UP at take-up while nothing disturbs the link in between.
  // A link with AUTO set that reads down here can still come up before its take-up, and a stopped
  // link is taken as down because it goes down within four crossings.
  for (int l = 0; l < nl; l++) begin
    eng_in_use[l] = 1'b0;
    eng_copy[l] = {4'h0, 12'(cfg_bofs[l]), 5'h0, 3'(cfg_offset[l]), 1'b0, 3'(cfg_delay[l]), 2'b00, cfg_auto[l],
                   cfg_mask[l]};
    if (!links[l] || cfg_mask[l] || cfg_bofs[l] != reg_trig_age || lk_in_reset[l] || lk_stop[l]) continue;
    read_status(l, word);
    eng_in_use[l] = word[ST_UP];
  end

  for (int w = 0; w < 4; w++) begin
    word = '0;
    for (int b = 0; b < 32; b++) if (32 * w + b < nl) word[b] = links[32*w+b];
    reg_write(REG_CAL_SEL + 16'(4 * w), word);
  end
  reg_write(REG_CAL_CFG, eng_cfg_word(mode));
  reg_write(REG_CAL_STICKY, 32'h3);
  eng_last_link = -1;
  for (int l = 0; l < nl; l++) begin
    eng_expect[l] = -1;
    eng_expect_delay[l] = -1;
    eng_expect_offset[l] = -1;
    if (links[l]) eng_last_link = l;
  end
  if (sys_edge % CYC > 8) wait_cycle(1);

  // The model lets a selected link join the trigger at any time from here until its calcfg record.
  for (int l = 0; l < nl; l++) if (links[l]) log_line($sformatf("calrun %0d %0d", now_fs(), l));
  eng_start_edge = sys_edge + 2;
  reg_write(REG_CAL_CMD, 32'h1);
  eng_busy_edge = eng_start_edge;
  eng_runs++;
endtask

// Polls BUSY once per crossing until it clears, and checks the time bound of the run.
task eng_wait(input linkset_t links, input string where);
  logic [31:0] status;
  longint bound;
  longint limit;
  bound = eng_bound_xings(links);
  limit = eng_start_edge + (bound + 50) * CYC;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0]) break;
    eng_busy_edge = sys_edge;
    if (sys_edge > limit) break;
    wait_xings(1);
  end
  $display("caleng: %s: %0d links, BUSY for at least %0d crossings, bound %0d", where, count_links(links),
           (eng_busy_edge - eng_start_edge) / CYC, bound);
  if (eng_busy_edge - eng_start_edge > bound * CYC) begin
    eng_overruns++;
    tb_error($sformatf("%s: BUSY still set %0d cycles after START, bound %0d crossings", where,
                       eng_busy_edge - eng_start_edge, bound));
  end
endtask

task eng_run(input linkset_t links, input int mode, input string where);
  eng_start(links, mode);
  eng_wait(links, where);
endtask

// LNK_CFG as the engine must leave it, with the fields it may leave open cleared in care.
function void eng_expect_cfg(int l, int e, output logic [31:0] want, output logic [31:0] care);
  int code;
  code = (eng_expect[l] >= 0) ? eng_expect[l] : pre_result[l][e];
  care = 32'h0FFF_0773;
  want = {4'h0, 12'(pre_bofs[l][e]), 5'h0, 3'(pre_offset[l][e]), 1'b0, 3'(pre_delay[l][e]), 2'b00,
          cfg_auto[l], 1'b0};
  if (code != RES_DONE && eng_in_use[l]) begin
    want = eng_copy[l];
  end else if (code != RES_DONE) begin
    want[0] = 1'b1;
    care[27:16] = '0;
    if (eng_expect[l] >= 0) begin
      want[6:4] = 3'(eng_expect_delay[l]);
      want[10:8] = 3'((eng_expect_offset[l] >= 0) ? eng_expect_offset[l] : 4);
      if (eng_expect_delay[l] < 0) care[10:4] = '0;
    end else if (code == RES_NO_BORDER) begin
      want[10:8] = 3'd4;
    end else begin
      want[10:8] = 3'(pre_offset_last[l][e]);
    end
  end
endfunction

// RESULT CHECK
// Takes the prediction of either edge choice that matches WR_DELAY, so that a link edge on the
// strobe edge or within the pulse path budget after it may go either way.
task eng_check(input linkset_t links, input int mode, input int target, input string where);
  logic [31:0] data;
  logic [31:0] want;
  logic [31:0] care;
  bit failed;
  int e;
  int code;
  int result;
  failed = 1'b0;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    predict_engine(l, mode, target);
    reg_read(REG_CAL_RESULT + 16'(4 * l), data);
    result = int'(data[2:0]);
    eng_result[l] = result;

    // on an open link edge the model takes the prediction only after the first read
    if (pulse_edge_open(l))
      log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), l, 32'h0, 32'h0));
    e = 0;
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1 && !pulse_edge_open(l)) break;
      if (pass == 0) eng_expect_cfg(l, 0, want, care);
      else eng_expect_cfg(l, e, want, care);
      if (pass == 1 || !pulse_edge_open(l))
        log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), l, want, care));
      reg_read(lnk_addr(l, LNK_CFG), data);
      if (pulse_edge_open(l) && int'(data[6:4]) == pre_delay[l][1] &&
          int'(data[6:4]) != pre_delay[l][0])
        e = 1;
    end
    code = (eng_expect[l] >= 0) ? eng_expect[l] : pre_result[l][e];
    if (code != RES_DONE) failed = 1'b1;

    if (result != code)
      tb_error($sformatf("%s: link %0d phase %0d: CAL_RESULT %s, expected %s", where, l, lk_phase[l],
                         res_name(result), res_name(code)));
    if (((data ^ want) & care) != 0)
      tb_error($sformatf("%s: link %0d phase %0d: LNK_CFG %08h, expected %08h on bits %08h", where, l,
                         lk_phase[l], data, want, care));
    cfg_mask[l] = want[0];
    cfg_delay[l] = int'(want[6:4]);
    cfg_offset[l] = int'(want[10:8]);
    if (care[27:16] != 0) cfg_bofs[l] = int'(want[27:16]);
    else cfg_bofs[l] = int'(data[27:16]);
    $display("caleng: %s link %0d %s phase %0d: %s (expected %s), c %0d, WR_DELAY %0d, RD_OFFSET %0d, BCID_OFS %0d, ages %0d..%0d, map %02h",
             where, l, link_kind(l), lk_phase[l], res_name(result), res_name(code), pre_border[l][e],
             data[6:4], data[10:8], data[27:16], pre_age_min[l][e], pre_age_old[l][e], pre_map[l][e]);

    // border, map and ages of the link finished last
    if (l != eng_last_link) continue;
    reg_read(REG_CAL_LAST, data);
    if (int'(data[6:0]) != l || int'(data[10:8]) != code)
      tb_error($sformatf("%s: CAL_LAST %08h, expected link %0d result %s", where, data, l, res_name(code)));
    if (eng_expect[l] < 0 && code != RES_LINK_ERRORS && code != RES_NO_BORDER) begin
      if (int'(data[14:12]) != pre_border[l][e] || int'(data[23:16]) != pre_map[l][e])
        tb_error($sformatf("%s: CAL_LAST %08h, expected border %0d and scan map %02h", where, data,
                           pre_border[l][e], pre_map[l][e]));
    end
    if (code == RES_DONE || code == RES_TARGET_OUTSIDE) begin
      reg_read(REG_CAL_AGES, data);
      if (int'(data[11:0]) != pre_age_min[l][e] || int'(data[27:16]) != pre_age_old[l][e])
        tb_error($sformatf("%s: CAL_AGES %08h, expected age_min %0d and age_old %0d", where, data,
                           pre_age_min[l][e], pre_age_old[l][e]));
    end
  end
  reg_read(REG_CAL_STICKY, data);
  if (data[1:0] != {failed, 1'b1})
    tb_error($sformatf("%s: CAL_STICKY %0b, expected DONE 1 and FAILED %0d", where, data[1:0], failed));
  reg_read(REG_CAL_STATUS, data);
  if (data[0]) tb_error($sformatf("%s: BUSY set after the run", where));
endtask

// Settings after a run for traffic: AUTO on, the checks of the model from the new settings.
task eng_operational(input linkset_t links, input int trig_age);
  bit ok;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    cfg_auto[l] = 1'b1;
    lnk_cfg_apply(l);
  end
  set_trig_age(trig_age);
  wait_up(links, 40, ok);
  if (!ok) tb_error("calibrated links not up");
  wait_xings(10);
  clear_flags(all_links());
endtask

// Common target age inside every usable window, one above the minimum where possible.
function int eng_target(linkset_t links);
  int target;
  target = eng_common_age + 2;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    predict_engine(l, 0, 0);
    if (pre_age_old[l][0] - 1 < target) target = pre_age_old[l][0] - 1;
  end
  if (target < eng_common_age) target = eng_common_age;
  return target;
endfunction

// The procedure of smp_tb_calib.svh, run through the registers on the same phases and labels,
// must measure what the predictions say, because both are taken from the specification.
task eng_cross_check(input linkset_t links, input string where);
  int e;
  int offset;
  int mismatches;
  mismatches = 0;
  cal_write_side(links);
  cal_read_minlat(links);
  cal_read_scan(links);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    predict_engine(l, 0, 0);
    e = (pulse_edge_open(l) && cal_change[l] == pre_border[l][1] &&
         cal_change[l] != pre_border[l][0]) ? 1 : 0;
    for (int d = 0; d < 8; d++) if (cal_sample[l][d] != pre_bcid[l][e][d]) mismatches++;
    if (cal_change[l] != pre_border[l][e] || cal_age_min[l] != pre_age_min[l][e]) mismatches++;
    for (int k = 0; k < 8; k++) begin
      offset = pos_mod(pre_offset_min[l][e] - k, 8);
      if (pre_map[l][e][offset] &&
          (!cal_scan_ok[l][offset] || cal_scan_age[l][offset] != pos_mod(pre_age_min[l][e] + k, reg_orbit)))
        mismatches++;
    end
    if (mismatches != 0) begin
      tb_error($sformatf("%s: link %0d phase %0d: procedure c %0d age %0d, predicted c %0d age %0d map %02h", where,
                         l, lk_phase[l], cal_change[l], cal_age_min[l], pre_border[l][e], pre_age_min[l][e],
                         pre_map[l][e]));
      mismatches = 0;
    end
  end
endtask

// LINKS LEFT OUT OF A RUN
// Settings of the prediction, written by hand, so that the links run in the trigger during a run.
task eng_hand_config(input linkset_t links, input int mode, input int target);
  bit ok;
  if (links == 0) return;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    predict_engine(l, mode, target);
    if (pre_result[l][0] != RES_DONE)
      tb_error($sformatf("link %0d phase %0d: no hand settings, prediction %s", l, lk_phase[l],
                         res_name(pre_result[l][0])));
    cfg_mask[l] = 1'b0;
    cfg_auto[l] = 1'b1;
    cfg_delay[l] = pre_delay[l][0];
    cfg_offset[l] = pre_offset[l][0];
    cfg_bofs[l] = pre_bofs[l][0];
    lnk_cfg_apply(l);
  end
  set_trig_age((mode == 0) ? eng_common_age : target);
  align_links(all_links());
  wait_up(links, 40, ok);
  if (!ok) tb_error("links with hand settings not up");
  wait_xings(2);
  clear_flags(all_links());
endtask

task eng_check_untouched(input linkset_t links, input string where);
  linkset_t flagged;
  logic [31:0] data;
  logic [31:0] want;
  logic [3:0] flags;
  if (links == 0) return;
  read_linkset(REG_LINK_FLAGGED, flagged);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    want = {4'h0, 12'(cfg_bofs[l]), 5'h0, 3'(cfg_offset[l]), 1'b0, 3'(cfg_delay[l]), 2'b00, cfg_auto[l],
            cfg_mask[l]};
    reg_read(lnk_addr(l, LNK_CFG), data);
    if (data != want) tb_error($sformatf("%s: unselected link %0d: LNK_CFG %08h, was %08h", where, l, data, want));
    reg_read(REG_CAL_RESULT + 16'(4 * l), data);
    if (data[2:0] != 3'(RES_NONE))
      tb_error($sformatf("%s: unselected link %0d: CAL_RESULT %s", where, l, res_name(int'(data[2:0]))));
    if (flagged[l]) begin
      read_sticky(l, flags);
      tb_error($sformatf("%s: unselected link %0d: LNK_STICKY %04b after the run", where, l, flags));
    end
  end
  $display("caleng: %s: %0d unselected links kept their settings and ran without flags", where,
           count_links(links));
endtask

// PHASE SWEEP WITH THE ENGINE
// The engine calibrates the selected links. The others take the predicted settings by hand, and
// their frames are checked by the model while the engine runs. They are kept off the word edges,
// where the prediction cannot tell which edge takes the pulse.
task eng_sweep(input linkset_t selected, input int batches, input bit cross_check);
  linkset_t others;
  int deltas[$];
  int in_type;
  int count;
  int target;
  others = all_links() & ~selected;
  deltas = '{-20, -10, 0, 10, 20};
  sweep_worst_fs = 0;
  sweep_worst_at = "none";
  for (int b = 0; b < batches; b++) begin
    for (int l = 0; l < nl; l++) begin
      in_type = (l < num_barrel) ? l : l - num_barrel;
      count = (l < num_barrel) ? num_barrel : num_endcap;
      sweep_ref[l] = ((in_type * batches + b) * UI_PER_XING) / (count * batches);
      if (others[l] && pos_mod(sweep_ref[l], UI_PER_WORD) == 0) sweep_ref[l]++;
      sweep_row[l] = "";
    end
    if (b == 0) begin
      for (int l = 0; l < nl; l++) lk_phase[l] = sweep_ref[l];
      bring_up(16, 0, 0, 0, 1'b0);
    end else begin
      for (int l = 0; l < nl; l++) phy_reset(l, sweep_ref[l], 5, 0);
      wait_xings(10);
    end
    log_check(1'b0);
    eng_set_labels(all_links(), eng_common_age);
    for (int l = 0; l < nl; l++) log_dc(l, 1'b1);
    if (cross_check) eng_cross_check(selected, $sformatf("batch %0d procedure", b));

    // minimum latency
    eng_hand_config(others, 0, 0);
    for (int l = 0; l < nl; l++) if (others[l]) log_dc(l, 1'b0);
    log_point($sformatf("calibration batch %0d minimum latency", b));
    if (others != 0) log_check(1'b1);
    eng_run(selected, 0, $sformatf("batch %0d mode 0", b));
    log_check(1'b0);
    eng_check(selected, 0, 0, $sformatf("batch %0d mode 0", b));
    eng_check_untouched(others, $sformatf("batch %0d mode 0", b));
    check_arm_position(selected);
    eng_operational(selected, eng_common_age);
    for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
    foreach (deltas[i]) sweep_point("min", b, deltas[i], 1'b1);

    // target mode, back at the calibration phase
    for (int l = 0; l < nl; l++) phy_reset(l, sweep_ref[l], 5, 0);
    wait_xings(10);
    target = eng_target(all_links());
    set_trig_age(target);
    eng_hand_config(others, 1, target);
    for (int l = 0; l < nl; l++) log_dc(l, selected[l]);
    log_point($sformatf("calibration batch %0d target %0d", b, target));
    if (others != 0) log_check(1'b1);
    eng_run(selected, 1, $sformatf("batch %0d mode 1", b));
    log_check(1'b0);
    eng_check(selected, 1, target, $sformatf("batch %0d mode 1", b));
    eng_check_untouched(others, $sformatf("batch %0d mode 1", b));
    eng_operational(selected, target);
    for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
    foreach (deltas[i]) sweep_point("target", b, deltas[i], 1'b1);

    $display("map: batch %0d, engine calibration, minimum latency then target age %0d, running offsets %0d to %0d UI",
             b, target, deltas[0], deltas[deltas.size()-1]);
    for (int l = 0; l < nl; l++)
      $display("map: %s ref %3d |%s|%s|", link_kind(l), sweep_ref[l], sweep_row[l].substr(0, 4),
               sweep_row[l].substr(5, 9));
  end
  $display("sweep: worst synchronization latency %.3f ns at %s", real'(sweep_worst_fs) / 1e6, sweep_worst_at);
endtask

task test_cal_sweep();
  int batches;
  batches = $test$plusargs("sweep_full") ? 20 : 2;
  void'($value$plusargs("sweep_batches=%d", batches));
  eng_sweep(all_links(), batches, 1'b1);
endtask

// LARGE BUILD
// First and last link of each link type, which with link 95 puts a selected link in every
// CAL_SEL word. Each selected link adds about 260 crossings per run, so the procedure
// cross-check is left to sweep-cal-large.
task test_cal_large();
  linkset_t selected;
  int picks[$];
  picks = '{0, num_barrel - 1, num_barrel, 95, nl - 1};
  selected = '0;
  foreach (picks[i]) if (picks[i] < nl) selected[picks[i]] = 1'b1;
  $display("caleng: %0d of %0d links selected, CAL_SEL %08h %08h %08h %08h", count_links(selected), nl,
           selected[31:0], selected[63:32], selected[95:64], selected[103:96]);
  eng_sweep(selected, 1, 1'b0);
endtask

// 20 PHY RESETS PER LINK AFTER ENGINE CALIBRATION
task eng_reset_rounds(input int rounds, input string mode);
  int offset_words[MAX_LINKS];
  int start[MAX_LINKS];
  int choice;
  int moves[MAX_LINKS][2];
  bit ok;
  for (int l = 0; l < nl; l++) begin
    offset_words[l] = 0;
    moves[l][0] = 0;
    moves[l][1] = 0;
  end
  log_check(1'b1);
  wait_xings(4);
  for (int r = 0; r < rounds; r++) begin
    log_point($sformatf("%s reset round %0d", mode, r));
    for (int l = 0; l < nl; l++) start[l] = tb_rand(8);
    for (int t = 0; t < 8; t++) begin
      for (int l = 0; l < nl; l++) begin
        if (start[l] != t) continue;
        // alternate so that every link moves both ways within one word of calibration
        choice = (offset_words[l] != 0) ? 0 : ((r % 4 == 1) ? 1 : (r % 4 == 3) ? -1 : tb_rand(3) - 1);
        if (choice > offset_words[l]) moves[l][0]++;
        if (choice < offset_words[l]) moves[l][1]++;
        offset_words[l] = choice;
        log_dc(l, 1'b1);
        phy_reset(l, phase_cal[l] + UI_PER_WORD * choice, 20 + tb_rand(200), tb_rand(17));
      end
      wait_xings(1);
    end
    wait_up(all_links(), 60, ok);
    if (!ok) tb_error($sformatf("%s: links not up again after reset round %0d", mode, r));
    wait_xings(2);
    for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
    wait_xings(4);
    for (int l = 0; l < nl; l++) begin
      if (!tx_last_map[l]) tb_error($sformatf("%s round %0d: link %0d not in the used-link map", mode, r, l));
    end
  end
  log_check(1'b0);
  for (int l = 0; l < nl; l++) begin
    expect_flags(l, 4'h0, 4'h3, $sformatf("%s after the PHY resets", mode));
    if (moves[l][0] == 0 || moves[l][1] == 0)
      tb_error($sformatf("%s: link %0d latency moved up %0d and down %0d times", mode, l, moves[l][0],
                         moves[l][1]));
  end
endtask

task test_cal_phyreset(input int rounds);
  int target;
  random_phases(1'b0);
  bring_up(16, 0, tb_rand(11), 0, 1'b1);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  for (int l = 0; l < nl; l++) phase_cal[l] = lk_phase[l];

  log_point("engine minimum latency");
  eng_run(all_links(), 0, "mode 0");
  eng_check(all_links(), 0, 0, "mode 0");
  eng_operational(all_links(), eng_common_age);
  eng_reset_rounds(rounds, "min");

  // The minimum-latency rounds can leave a link one word early. The target rounds move
  // about the phase of the target calibration, so no reset lands two words away.
  for (int l = 0; l < nl; l++) phase_cal[l] = lk_phase[l];
  target = eng_target(all_links());
  set_trig_age(target);
  log_point($sformatf("engine target %0d", target));
  eng_run(all_links(), 1, "mode 1");
  eng_check(all_links(), 1, target, "mode 1");
  eng_operational(all_links(), target);
  eng_reset_rounds(rounds, "target");
endtask

// CORNER CASES WITH THE ENGINE
task test_cal_corner();
  int frames;
  int wraps;
  int on_eof[2];
  int moves[4] = '{1, -1, -1, 1};
  int offset_words;
  int links[2];
  int e;
  longint lat_before[MAX_LINKS];
  longint lat;
  bit ok;
  for (int l = 0; l < nl; l++) lk_phase[l] = UI_PER_WORD * (l % 8) + ((l % 2 == 1) ? 1 : 19);
  bring_up(16, 6, 0, 0, 1'b0);
  log_check(1'b0);

  // step 0 BCID at ORBIT_LEN - 2, ORBIT_LEN - 1 or 0, so the border falls on either side of the wrap
  for (int l = 0; l < nl; l++) begin
    predict_engine(l, 0, 0);
    frames = predict_slot_age(l, 0, 4, 1'b0, ok, e);
    lk_label[l] = pos_mod(-frames - (orbit_len - 2 + l % 3), orbit_len);
    phase_cal[l] = lk_phase[l];
  end
  log_point("engine calibration across the orbit wrap");
  eng_run(all_links(), 0, "wrap");
  eng_check(all_links(), 0, 0, "wrap");
  check_arm_position(all_links());
  wraps = 0;
  on_eof[0] = 0;
  on_eof[1] = 0;
  for (int l = 0; l < nl; l++) begin
    predict_engine(l, 0, 0);
    if (pre_bcid[l][0][0] == orbit_len - 1 && pre_bcid[l][0][pre_border[l][0]] == 0) wraps++;
    for (int d = 0; d < 8; d++) if (pre_arm[l][0][d] == 0) on_eof[(l < num_barrel) ? 0 : 1]++;
    if (pre_border[l][0] > 0 && pre_arm[l][0][pre_border[l][0]-1] != 0)
      tb_error($sformatf("link %0d: border %0d does not follow the pulse on the end-of-frame word", l,
                         pre_border[l][0]));
  end
  $display("corner: %0d links cross the wrap at their border, pulse on the end-of-frame word %0d barrel and %0d endcap steps",
           wraps, on_eof[0], on_eof[1]);
  if (wraps == 0 || on_eof[0] == 0 || on_eof[1] == 0) tb_error("wrap or pulse on the end-of-frame word not reached");

  // every link on one age, then latency moves both ways after PHY resets
  for (int l = 0; l < nl; l++) begin
    lk_label[l] += reg_orbit + eng_common_age - cfg_bofs[l];
    lk_label[l] = pos_mod(lk_label[l], reg_orbit);
    cfg_bofs[l] = eng_common_age;
  end
  eng_operational(all_links(), eng_common_age);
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

// ERRORS, REFUSED WRITES AND RESET WITH THE ENGINE
// Waits until the engine works on a link, or gives up after the bound of the run.
task eng_wait_link(input int link, input linkset_t links, output bit found);
  logic [31:0] status;
  longint limit;
  limit = eng_start_edge + eng_bound_xings(links) * CYC;
  found = 1'b0;
  while (sys_edge < limit) begin
    reg_read(REG_CAL_STATUS, status);
    if (status[0] && int'(status[14:8]) == link) begin
      found = 1'b1;
      return;
    end
    if (!status[0]) return;
    wait_cycle(3);
  end
endtask

task test_cal_errors();
  linkset_t links;
  logic [31:0] data;
  logic [31:0] hand_cfg;
  bit found;
  bit slverr;
  int quiet;
  int step_xings;
  logic [31:0] status;
  random_phases(1'b1);
  bring_up(16, 0, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  for (int l = 0; l < nl; l++) log_dc(l, 1'b1);

  // register rules while idle
  reg_read(REG_CAL_CFG, data);
  if (data != CAL_CFG_RESET) tb_error($sformatf("CAL_CFG reads %08h after reset", data));
  reg_read(REG_CAL_RESULT, data);
  if (data != 0) tb_error($sformatf("CAL_RESULT of link 0 reads %08h after reset", data));
  reg_write_refused(REG_CAL_CFG, 32'h0003_0000);
  reg_read(REG_CAL_CFG, data);
  if (data != CAL_CFG_RESET) tb_error($sformatf("CAL_CFG reads %08h after a refused write", data));
  reg_read(REG_CAL_CMD, data);
  if (data != 0) tb_error($sformatf("CAL_CMD reads %08h", data));

  // a run without selected links ends at once
  log_point("empty selection");
  eng_run('0, 0, "empty selection");
  reg_read(REG_CAL_STICKY, data);
  if (data[1:0] != 2'b01) tb_error($sformatf("empty selection: CAL_STICKY %0b", data[1:0]));

  // missing BCR: every link of the run ends with TIMEOUT and the engine finishes
  log_point("missing BCR");
  links = single(0) | single(num_barrel);
  ttc_bcr_enable = 1'b0;
  eng_start(links, 0);
  reg_read(REG_CAL_RESULT + 16'(4 * num_barrel), data);
  if (data[2:0] != 3'(RES_PENDING)) tb_error($sformatf("missing BCR: second link result %0d, not PENDING", data[2:0]));
  eng_wait(links, "missing BCR");
  ttc_bcr_enable = 1'b1;
  eng_expect[0] = RES_TIMEOUT;
  eng_expect[num_barrel] = RES_TIMEOUT;
  eng_expect_delay[0] = 0;
  eng_expect_delay[num_barrel] = 0;
  eng_check(links, 0, 0, "missing BCR");
  wait_xings(2 * orbit_len);

  // selected run with writes while busy, one link with lasting errors, one with errors that stop
  log_point("errors during the write sweep");
  links = single(1) | single(2) | single(3) | single(num_barrel + 1);
  eng_start(links, 0);
  reg_write_refused(REG_CAL_CMD, 32'h1);
  reg_write_refused(REG_CAL_CFG, eng_cfg_word(1));
  reg_write_refused(REG_CAL_SEL, 32'hFFFF_FFFF);
  reg_read(REG_CAL_CFG, data);
  if (data != eng_cfg_word(0)) tb_error($sformatf("CAL_CFG reads %08h after refused writes", data));
  reg_read(REG_CAL_SEL, data);
  if (data[3:0] != 4'b1110) tb_error($sformatf("CAL_SEL[0] reads %08h after a refused write", data));
  eng_wait_link(2, links, found);
  if (!found) tb_error("engine never worked on link 2");
  lk_err_every[2] = 5;
  eng_wait_link(3, links, found);
  if (!found) tb_error("engine never worked on link 3");
  lk_err_every[2] = 0;
  lk_err_every[3] = 5;
  wait_xings(orbit_len + orbit_len / 2);
  lk_err_every[3] = 0;
  step_xings = 0;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0] || int'(status[14:8]) != 3 || int'(status[19:16]) != 0) break;
    step_xings++;
    wait_xings(1);
  end
  step_xings += orbit_len + orbit_len / 2;
  $display("calerr: step 0 of link 3 took %0d crossings with errors in the first %0d", step_xings,
           orbit_len + orbit_len / 2);
  if (step_xings <= orbit_len + 8) tb_error("step 0 of link 3 was not repeated");
  eng_wait(links, "errors during the write sweep");
  eng_expect[2] = RES_LINK_ERRORS;
  eng_expect_delay[2] = 0;
  eng_check(links, 0, 0, "errors during the write sweep");

  // link held in reset and link with a stopped clock, then the next link is calibrated
  log_point("link in reset and stopped clock");
  links = single(4) | single(num_barrel + 2) | single(num_barrel + 3);
  lk_rst_edges[4] = 1_000_000;
  lk_rst_req[4]++;
  lk_stop[num_barrel+2] = 1'b1;
  wait_xings(2);
  eng_run(links, 0, "link in reset and stopped clock");
  lk_rst_edges[4] = 1;
  lk_rst_req[4]++;
  lk_stop[num_barrel+2] = 1'b0;
  // both still see their BCRs, so every repeat ends on an invalid sample
  eng_expect[4] = RES_LINK_ERRORS;
  eng_expect[num_barrel+2] = RES_LINK_ERRORS;
  eng_check(links, 0, 0, "link in reset and stopped clock");
  wait_xings(20);

  // unselected link keeps its hand settings and stays in the trigger during a run
  log_point("selected and unselected link");
  links = all_links() & ~single(5);
  eng_run(links, 0, "calibration of every link");
  eng_check(links, 0, 0, "calibration of every link");
  eng_operational(links, eng_common_age);
  predict_engine(5, 0, 0);
  cfg_mask[5] = 1'b0;
  cfg_auto[5] = 1'b1;
  cfg_delay[5] = pre_delay[5][0];
  cfg_offset[5] = pre_offset[5][0];
  cfg_bofs[5] = pre_bofs[5][0];
  lnk_cfg_apply(5);
  align_links(single(5));
  wait_xings(12);
  reg_read(lnk_addr(5, LNK_CFG), hand_cfg);
  reg_read(REG_CAL_RESULT + 16'(4 * 5), data);
  lk_label[6] = pos_mod(lk_label[6] + 1, reg_orbit);
  for (int l = 0; l < nl; l++) if (l != 6) log_dc(l, 1'b0);
  clear_flags(all_links());
  log_check(1'b1);
  eng_start(single(6), 0);
  quiet = 0;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0]) break;
    read_status(5, data);
    if (!data[ST_UP]) quiet++;
    wait_xings(1);
  end
  eng_wait(single(6), "selected link 6");
  log_check(1'b0);
  eng_check(single(6), 0, 0, "selected link 6");
  reg_read(lnk_addr(5, LNK_CFG), data);
  if (data != hand_cfg) tb_error($sformatf("unselected link 5: LNK_CFG %08h, was %08h", data, hand_cfg));
  reg_read(REG_CAL_RESULT + 16'(4 * 5), data);
  if (data[2:0] != 3'(RES_NONE)) tb_error($sformatf("unselected link 5: CAL_RESULT %0d", data[2:0]));
  if (quiet != 0) tb_error($sformatf("unselected link 5 down in %0d polls during the run", quiet));
  expect_flags(5, 4'h0, 4'hF, "unselected link");

  // software override of every result after the run
  log_point("software override");
  cfg_delay[6] = (cfg_delay[6] + 3) % 8;
  cfg_offset[6] = (cfg_offset[6] + 7) % 8;
  cfg_bofs[6] = eng_common_age;
  cfg_mask[6] = 1'b1;
  lnk_cfg_apply(6);
  reg_read(lnk_addr(6, LNK_CFG), data);
  if (int'(data[6:4]) != cfg_delay[6] || int'(data[10:8]) != cfg_offset[6] || int'(data[27:16]) != cfg_bofs[6] ||
      !data[0])
    tb_error($sformatf("software override of link 6: LNK_CFG reads %08h", data));
  cfg_mask[6] = 1'b0;
  cfg_delay[6] = pre_delay[6][0];
  cfg_offset[6] = pre_offset[6][0];
  lk_label[6] = pos_mod(lk_label[6] - 1, reg_orbit);
  lnk_cfg_apply(6);
  reg_write(REG_CAL_RESULT + 16'(4 * 6), 32'h0);
  reg_read(REG_CAL_RESULT + 16'(4 * 6), data);
  if (data[2:0] != 3'(RES_DONE)) tb_error($sformatf("CAL_RESULT is read-only, reads %0d after a write", data[2:0]));
  align_links(single(6));
  wait_xings(12);
  log_dc(6, 1'b0);
  clear_flags(all_links());
  run_checked(20);

  // system reset while the engine runs, and an access in the first cycle after it
  log_point("system reset during a run");
  eng_start(all_links(), 0);
  wait_xings(3 * orbit_len);
  while ((sys_edge / CYC) % longint'(orbit_len) != 2) @(posedge vif.clk_sys);
  sys_reset_assert();
  wait_xings(3);
  sys_reset_release();
  reg_read(REG_CAL_STATUS, data);
  if (data[0]) tb_error($sformatf("CAL_STATUS %08h in the first cycle after the system reset", data));
  reg_write_status(REG_CAL_CFG, eng_cfg_word(0), 4'hF, slverr);
  if (slverr) tb_error("CAL_CFG write refused after the system reset");
  reg_read(REG_CAL_RESULT, data);
  if (data != 0) tb_error($sformatf("CAL_RESULT of link 0 reads %08h after the system reset", data));
  wait_xings(2);
  reg_read(REG_CAL_STATUS, data);
  if (data[0]) tb_error("BUSY set again after the system reset");
endtask

// LARGE BUILD: ERRORS, RESETS, OVERRIDES AND CORNERS
// Every run selects links in all four CAL_SEL words. The links left out carry the predicted
// settings by hand and are checked by the model while the engine runs.
int eng_steps_seen[MAX_LINKS];  // bit s set when CAL_STATUS showed step s of the link

function linkset_t link_set(int picks[$]);
  linkset_t set;
  set = '0;
  foreach (picks[i]) if (picks[i] < nl) set[picks[i]] = 1'b1;
  return set;
endfunction

function string cal_sel_words(linkset_t links);
  return $sformatf("CAL_SEL %08h %08h %08h %08h", links[31:0], links[63:32], links[95:64], links[103:96]);
endfunction

// Selected links unmasked with BCID_OFS at TRIG_AGE, so that only calibration keeps them out.
task eng_prepare(input linkset_t links);
  logic [31:0] data;
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    reg_read(lnk_addr(l, LNK_CFG), data);
    cfg_mask[l] = 1'b0;
    cfg_auto[l] = 1'b0;
    cfg_delay[l] = int'(data[6:4]);
    cfg_offset[l] = int'(data[10:8]);
    cfg_bofs[l] = reg_trig_age;
    lnk_cfg_apply(l);
    read_status(l, data);
    if (!data[ST_ADMITTED]) tb_error($sformatf("link %0d: ADMITTED clear before the run", l));
  end
endtask

// Polls once per crossing until BUSY clears. The link under calibration must rise through the
// selected links and show the steps of its result. Then the checks of eng_wait.
task eng_watch(input linkset_t links, input string where);
  logic [31:0] status;
  linkset_t seen;
  longint limit;
  int last;
  int link;
  int step;
  seen = '0;
  last = -1;
  for (int l = 0; l < nl; l++) eng_steps_seen[l] = 0;
  limit = eng_start_edge + (eng_bound_xings(links) + 50) * CYC;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0] || sys_edge > limit) break;
    eng_busy_edge = sys_edge;
    link = int'(status[14:8]);
    step = int'(status[19:16]);
    // before its first link the engine may still name the last link of the previous run
    if (last < 0 && (link >= nl || !links[link])) begin
      wait_xings(1);
      continue;
    end
    if (link >= nl || !links[link] || link < last) begin
      tb_error($sformatf("%s: CAL_STATUS %08h names link %0d after link %0d", where, status, link, last));
    end else begin
      seen[link] = 1'b1;
      eng_steps_seen[link] |= 1 << step;
    end
    last = link;
    wait_xings(1);
  end
  eng_wait(links, where);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    if (!seen[l]) tb_error($sformatf("%s: CAL_STATUS never named link %0d", where, l));
    if (eng_expect[l] < 0 && (eng_steps_seen[l][7:0] != 8'hFF || eng_steps_seen[l][15:8] == 0))
      tb_error($sformatf("%s: link %0d showed steps %04h", where, l, eng_steps_seen[l]));
    if (eng_expect_delay[l] == 0 && eng_steps_seen[l] != 1)
      tb_error($sformatf("%s: link %0d failed in step 0 but showed steps %04h", where, l, eng_steps_seen[l]));
  end
endtask

// A link that failed before its scan leaves border 0, scan map 0 and ages 0.
task eng_check_last_empty(input string where);
  logic [31:0] data;
  reg_read(REG_CAL_LAST, data);
  if (data[23:12] != 0) tb_error($sformatf("%s: CAL_LAST %08h, expected border 0 and scan map 0", where, data));
  reg_read(REG_CAL_AGES, data);
  if (data != 0) tb_error($sformatf("%s: CAL_AGES %08h, expected 0", where, data));
endtask

// CAL_STICKY reaches irq through IRQ_STATUS bit 6, and its W1C takes irq down again.
task eng_check_irq(input string where);
  logic [31:0] data;
  reg_read(REG_IRQ_STATUS, data);
  if (!data[6]) tb_error($sformatf("%s: IRQ_STATUS %08h without the calibration bit", where, data));
  if (!vif.irq) tb_error($sformatf("%s: irq low with CAL_STICKY set and unmasked", where));
  reg_write(REG_CAL_STICKY, 32'h3);
  repeat (4) @(posedge vif.clk_sys);
  reg_read(REG_CAL_STICKY, data);
  if (data[1:0] != 0) tb_error($sformatf("%s: CAL_STICKY %0b after its W1C", where, data[1:0]));
  reg_read(REG_IRQ_STATUS, data);
  if (data[6]) tb_error($sformatf("%s: IRQ_STATUS %08h after CAL_STICKY was cleared", where, data));
  if (vif.irq) tb_error($sformatf("%s: irq high after CAL_STICKY was cleared", where));
endtask

// The model stops checking first, then configuration may change.
task checks_off();
  log_check(1'b0);
  wait_xings(4);
endtask

task eng_expect_fail(input linkset_t links, input int code, input int delay, input int offset);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    eng_expect[l] = code;
    eng_expect_delay[l] = delay;
    eng_expect_offset[l] = offset;
  end
endtask

task test_cal_errors_large();
  linkset_t bcr_links;
  linkset_t fault_links;
  linkset_t run_links;
  linkset_t reset_links;
  linkset_t others;
  linkset_t overridden;
  logic [31:0] data;
  logic [31:0] want;
  int picks[$];
  int dead;
  int held;
  int stopped;
  int noisy;
  int good;
  bit found;
  bit slverr;
  bit ok;
  picks = '{3, 40, 70, 100};
  bcr_links = link_set(picks);
  dead = 9;
  held = num_barrel + 1;
  stopped = 94;
  noisy = 98;
  good = nl - 1;
  picks = '{dead, held, stopped, noisy};
  fault_links = link_set(picks);
  run_links = fault_links | single(good);
  picks = '{2, 50, 66, 101};
  reset_links = link_set(picks);
  others = all_links() & ~bcr_links & ~run_links;

  random_phases(1'b1);
  bring_up(16, 0, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  for (int l = 0; l < nl; l++) log_dc(l, 1'b1);

  eng_hand_config(others, 0, 0);
  for (int l = 0; l < nl; l++) if (others[l]) log_dc(l, 1'b0);
  reg_write(REG_IRQ_MASK, 32'h40);
  eng_prepare(bcr_links | run_links);
  wait_xings(2);
  clear_flags(all_links());

  // missing BCR: every link ends with TIMEOUT after its step 0, in link order
  log_point("missing BCR");
  $display("calerr: missing BCR, %s", cal_sel_words(bcr_links));
  log_check(1'b1);
  ttc_bcr_enable = 1'b0;
  eng_start(bcr_links, 0);
  eng_expect_fail(bcr_links, RES_TIMEOUT, 0, -1);
  if (vif.irq) tb_error("missing BCR: irq high with CAL_STICKY cleared");
  for (int l = 0; l < nl; l++) begin
    if (!bcr_links[l]) continue;
    reg_read(REG_CAL_RESULT + 16'(4 * l), data);
    if (data[2:0] != 3'(RES_PENDING)) tb_error($sformatf("missing BCR: link %0d result %0d, not PENDING", l, data[2:0]));
  end
  eng_watch(bcr_links, "missing BCR");
  ttc_bcr_enable = 1'b1;
  eng_check(bcr_links, 0, 0, "missing BCR");
  eng_check_last_empty("missing BCR");
  eng_check_irq("missing BCR");
  eng_check_untouched(others, "missing BCR");
  wait_xings(2 * orbit_len);
  checks_off();

  // a dead line, a link held in reset, a stopped clock and lasting code errors, then a good link
  log_point("dead link, link in reset, stopped clock and code errors");
  $display("calerr: dead link %0d, link %0d in reset, link %0d without clock, link %0d with errors, link %0d good, %s",
           dead, held, stopped, noisy, good, cal_sel_words(run_links));
  lk_idle[dead] = 1'b1;
  lk_err_every[noisy] = 5;
  lk_rst_edges[held] = 1_000_000;
  lk_rst_req[held]++;
  lk_stop[stopped] = 1'b1;
  wait_xings(4);
  clear_flags(all_links());
  log_check(1'b1);
  eng_start(run_links, 0);
  eng_expect_fail(fault_links, RES_LINK_ERRORS, 0, -1);
  eng_watch(run_links, "faulty links");
  log_check(1'b0);
  eng_check(run_links, 0, 0, "faulty links");
  eng_check_irq("faulty links");
  eng_check_untouched(others, "faulty links");

  // software settings over every result code: TIMEOUT, LINK_ERRORS and DONE
  log_point("software override");
  lk_idle[dead] = 1'b0;
  lk_err_every[noisy] = 0;
  lk_rst_edges[held] = 1;
  lk_rst_req[held]++;
  lk_stop[stopped] = 1'b0;
  wait_xings(8);
  overridden = bcr_links | run_links;
  cfg_mask[good] = 1'b1;
  cfg_delay[good] = (cfg_delay[good] + 3) % 8;
  cfg_offset[good] = (cfg_offset[good] + 7) % 8;
  cfg_bofs[good] = (cfg_bofs[good] + 5) % reg_orbit;
  lnk_cfg_apply(good);
  want = {4'h0, 12'(cfg_bofs[good]), 5'h0, 3'(cfg_offset[good]), 1'b0, 3'(cfg_delay[good]), 2'b00,
          cfg_auto[good], 1'b1};
  reg_read(lnk_addr(good, LNK_CFG), data);
  if (data != want) tb_error($sformatf("software override of link %0d: LNK_CFG %08h, expected %08h", good, data, want));
  for (int l = 0; l < nl; l++) begin
    if (!overridden[l]) continue;
    reg_write(REG_CAL_RESULT + 16'(4 * l), 32'h0);
    reg_read(REG_CAL_RESULT + 16'(4 * l), data);
    if (int'(data[2:0]) != eng_result[l])
      tb_error($sformatf("link %0d: CAL_RESULT %0d after a write, was %0d", l, data[2:0], eng_result[l]));
    predict_engine(l, 0, 0);
    if (pre_result[l][0] != RES_DONE)
      tb_error($sformatf("link %0d phase %0d: no software settings, prediction %s", l, lk_phase[l],
                         res_name(pre_result[l][0])));
    cfg_mask[l] = 1'b0;
    cfg_auto[l] = 1'b1;
    cfg_delay[l] = pre_delay[l][0];
    cfg_offset[l] = pre_offset[l][0];
    cfg_bofs[l] = pre_bofs[l][0];
    lnk_cfg_apply(l);
  end
  align_links(overridden);
  wait_up(overridden, 40, ok);
  if (!ok) tb_error("links with software settings not up");
  wait_xings(2);
  clear_flags(all_links());
  for (int l = 0; l < nl; l++) if (overridden[l]) log_dc(l, 1'b0);
  run_checked(20);
  for (int l = 0; l < nl; l++) begin
    if (!overridden[l]) continue;
    if (!tx_last_map[l]) tb_error($sformatf("link %0d with software settings not in the used-link map", l));
    expect_flags(l, 4'h0, 4'hF, "software settings");
  end
  $display("calerr: %0d links with software settings over TIMEOUT, LINK_ERRORS and DONE in the trigger",
           count_links(overridden));

  // system reset in the write sweep of link 50, and a read of CAL_STATUS in the first cycle.
  // Links 2 and 66 go idle first, so they have lost lock when the reset ends.
  log_point("system reset during a run");
  checks_off();
  for (int l = 0; l < nl; l++) if (reset_links[l]) log_dc(l, 1'b1);
  lk_idle[2] = 1'b1;
  lk_idle[66] = 1'b1;
  eng_start(reset_links, 0);
  forever begin
    eng_wait_link(50, reset_links, found);
    if (!found) break;
    reg_read(REG_CAL_STATUS, data);
    if (!data[0] || int'(data[19:16]) >= 2) break;
    wait_xings(4);
  end
  if (!found || !data[0] || int'(data[14:8]) != 50) tb_error("engine never reached step 2 of link 50");
  $display("calerr: system reset at CAL_STATUS %08h, %s", data, cal_sel_words(reset_links));
  ttc_bcr_enable = 1'b0;
  sys_reset_assert();
  wait_xings(3);
  sys_reset_release();
  reg_read(REG_CAL_STATUS, data);
  if (data != 0) tb_error($sformatf("CAL_STATUS %08h in the first cycle after the system reset", data));
  reg_read(REG_CAL_CFG, data);
  if (data != CAL_CFG_RESET) tb_error($sformatf("CAL_CFG %08h after the system reset", data));
  for (int w = 0; w < 4; w++) begin
    reg_read(REG_CAL_SEL + 16'(4 * w), data);
    if (data != 0) tb_error($sformatf("CAL_SEL[%0d] %08h after the system reset", w, data));
  end
  reg_read(REG_CAL_STICKY, data);
  if (data != 0) tb_error($sformatf("CAL_STICKY %08h after the system reset", data));
  reg_read(REG_CAL_LAST, data);
  if (data != 0) tb_error($sformatf("CAL_LAST %08h after the system reset", data));
  reg_read(REG_CAL_AGES, data);
  if (data != 0) tb_error($sformatf("CAL_AGES %08h after the system reset", data));
  for (int l = 0; l < nl; l++) begin
    if (!(reset_links[l] || overridden[l])) continue;
    reg_read(REG_CAL_RESULT + 16'(4 * l), data);
    if (data != 0) tb_error($sformatf("CAL_RESULT of link %0d %08h after the system reset", l, data));
    reg_read(lnk_addr(l, LNK_CFG), data);
  end
  if (vif.irq) tb_error("irq high after the system reset");

  // Without a BCR the timing unit stays stopped, so no pulse is issued. Links 50 and 101 are
  // locked and not up, so auto-realign has a request pending and ALIGN_BUSY set, and they time
  // out before their first step. Links 2 and 66 lost lock and time out in step 0.
  log_point("run with the timing unit stopped");
  wait_xings(6);
  eng_retries = 0;
  eng_start(reset_links, 0);
  eng_expect_fail(reset_links & ~single(50) & ~single(101), RES_TIMEOUT, 0, -1);
  eng_expect_fail(single(50) | single(101), RES_TIMEOUT, 4, 5);
  eng_watch(reset_links, "timing unit stopped");
  eng_check(reset_links, 0, 0, "timing unit stopped");
  eng_check_last_empty("timing unit stopped");

  // second system reset while the engine works on link 66, and a CAL_SEL write in the first cycle
  log_point("second system reset during a run");
  eng_start(reset_links, 0);
  eng_wait_link(66, reset_links, found);
  if (!found) tb_error("engine never worked on link 66");
  sys_reset_assert();
  wait_xings(2);
  sys_reset_release();
  reg_write_status(REG_CAL_SEL + 16'd12, 32'h0000_0020, 4'hF, slverr);
  if (slverr) tb_error("CAL_SEL write refused in the first cycle after the system reset");
  for (int w = 0; w < 4; w++) begin
    reg_read(REG_CAL_SEL + 16'(4 * w), data);
    if (data != ((w == 3) ? 32'h20 : 32'h0)) tb_error($sformatf("CAL_SEL[%0d] %08h after the first-cycle write", w, data));
  end
  reg_read(REG_CAL_STATUS, data);
  if (data != 0) tb_error($sformatf("CAL_STATUS %08h after the second system reset", data));
  reg_read(REG_CAL_RESULT + 16'(4 * 66), data);
  if (data != 0) tb_error($sformatf("CAL_RESULT of link 66 %08h after the second system reset", data));
  eng_retries = 3;
  ttc_bcr_enable = 1'b1;
  for (int l = 0; l < nl; l++) lk_idle[l] = 1'b0;
  wait_xings(4);
endtask

// ADMISSION AROUND THE END OF A FAILED LINK
// A selected link starts unmasked with BCID_OFS at TRIG_AGE. Once the engine has taken it, it
// is under calibration and then masked by its failure, so ADMITTED must read 0 from then on.
// A link in use at START gets its settings back instead, so only its first reads are probed.
// LNK_STATUS is read back to back, every third cycle, with one CAL_STATUS read in seven, and the
// link taken before is read as well for a while after the engine moves on.
task eng_probe_admission(input linkset_t links, input string where, output int hits);
  logic [31:0] status;
  logic [31:0] data;
  int first;
  int current;
  int previous;
  int since;
  int link;
  int target;
  hits = 0;
  first = -1;
  for (int l = nl - 1; l >= 0; l--) if (links[l]) first = l;
  current = -1;
  previous = -1;
  since = 0;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0]) break;
    eng_busy_edge = sys_edge;
    link = int'(status[14:8]);
    if (link < nl && links[link] && (current < 0 ? link == first : link > current)) begin
      previous = current;
      current = link;
      since = 0;
    end
    if (current < 0) continue;
    for (int i = 0; i < 6; i++) begin
      target = (previous >= 0 && since < 4 && i % 2 == 1) ? previous : current;
      read_status(target, data);
      // A restored link is admitted again once released, which these reads cannot place. Its first
      // four rounds fall inside its first step, which lasts over ORBIT_LEN + 2 crossings without BCRs.
      if (eng_in_use[target] && (target != current || since >= 4)) continue;
      if (data[ST_ADMITTED]) begin
        hits++;
        tb_error($sformatf("%s: link %0d reads ADMITTED at edge %0d, taken by the engine and not finished DONE", where,
                           target, sys_edge));
      end
    end
    since++;
  end
  eng_wait(links, where);
endtask

task test_cal_admission();
  linkset_t selected;
  linkset_t others;
  int picks[$];
  int hits;
  int total;
  if (nl > 32) picks = '{5, 45, 80, 99};
  else picks = '{1, 9, 17, 23};
  selected = link_set(picks);
  others = all_links() & ~selected;
  random_phases(1'b1);
  bring_up(16, 0, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  for (int l = 0; l < nl; l++) log_dc(l, selected[l]);
  eng_hand_config(others, 0, 0);
  total = 0;
  eng_retries = 0;
  ttc_bcr_enable = 1'b0;
  for (int run = 0; run < 4; run++) begin
    checks_off();
    eng_prepare(selected);
    wait_xings(4);
    log_point($sformatf("admission probe run %0d", run));
    log_check(1'b1);
    eng_start(selected, 0);
    eng_expect_fail(selected, RES_TIMEOUT, 0, -1);
    eng_probe_admission(selected, $sformatf("run %0d", run), hits);
    log_check(1'b0);
    eng_check(selected, 0, 0, $sformatf("run %0d", run));
    total += hits;
  end
  ttc_bcr_enable = 1'b1;
  eng_retries = 3;
  $display("calerr: %0d reads of ADMITTED 1 over %0d failed links, %s", total, 4 * count_links(selected),
           cal_sel_words(selected));
endtask

// Corner cases of test_cal_corner on two links of each CAL_SEL word.
task test_cal_corner_large();
  linkset_t selected;
  linkset_t others;
  int picks[$];
  int frames;
  int wraps;
  int on_eof[2];
  int moves[4] = '{1, -1, -1, 1};
  int offset_words;
  int links[2];
  int e;
  longint lat_before[MAX_LINKS];
  longint lat;
  bit ok;
  picks = '{1, num_barrel - 2, num_barrel, 63, 64, 95, 96, nl - 1};
  selected = link_set(picks);
  others = all_links() & ~selected;
  for (int l = 0; l < nl; l++) lk_phase[l] = UI_PER_WORD * (l % 8) + ((l % 2 == 1) ? 1 : 19);
  bring_up(16, 6, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(others, eng_common_age);

  // step 0 BCID at ORBIT_LEN - 2, ORBIT_LEN - 1 or 0, so the border falls on either side of the wrap
  for (int l = 0; l < nl; l++) begin
    if (!selected[l]) continue;
    frames = predict_slot_age(l, 0, 4, 1'b0, ok, e);
    lk_label[l] = pos_mod(-frames - (orbit_len - 2 + l % 3), orbit_len);
    phase_cal[l] = lk_phase[l];
    log_dc(l, 1'b1);
  end
  eng_hand_config(others, 0, 0);
  log_point("engine calibration across the orbit wrap");
  $display("corner: %s", cal_sel_words(selected));
  log_check(1'b1);
  eng_run(selected, 0, "wrap");
  log_check(1'b0);
  eng_check(selected, 0, 0, "wrap");
  eng_check_untouched(others, "wrap");
  check_arm_position(selected);
  wraps = 0;
  on_eof[0] = 0;
  on_eof[1] = 0;
  for (int l = 0; l < nl; l++) begin
    if (!selected[l]) continue;
    predict_engine(l, 0, 0);
    if (pre_bcid[l][0][0] == orbit_len - 1 && pre_bcid[l][0][pre_border[l][0]] == 0) wraps++;
    for (int d = 0; d < 8; d++) if (pre_arm[l][0][d] == 0) on_eof[(l < num_barrel) ? 0 : 1]++;
    if (pre_border[l][0] > 0 && pre_arm[l][0][pre_border[l][0]-1] != 0)
      tb_error($sformatf("link %0d: border %0d does not follow the pulse on the end-of-frame word", l,
                         pre_border[l][0]));
  end
  $display("corner: %0d links cross the wrap at their border, pulse on the end-of-frame word %0d barrel and %0d endcap steps",
           wraps, on_eof[0], on_eof[1]);
  if (wraps == 0 || on_eof[0] == 0 || on_eof[1] == 0) tb_error("wrap or pulse on the end-of-frame word not reached");

  // selected links on the common age, then latency moves both ways after PHY resets
  for (int l = 0; l < nl; l++) begin
    if (!selected[l]) continue;
    lk_label[l] = pos_mod(lk_label[l] + reg_orbit + eng_common_age - cfg_bofs[l], reg_orbit);
    cfg_bofs[l] = eng_common_age;
  end
  eng_operational(selected, eng_common_age);
  for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
  links[0] = num_barrel - 2;
  links[1] = 96;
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
