// ENGINE SCAN ACROSS THE WRAP OF THE FRAME AGE

// Error-free scan steps of the last prediction, which depend on the link phase only.
function int wrap_steps(int link);
  int steps;
  steps = 0;
  for (int o = 0; o < 8; o++) if (pre_map[link][0][o]) steps++;
  return steps;
endfunction

function void wrap_set_label(int link, int age_min);
  lk_label[link] = pos_mod(age_min - reg_bc_load - predict_min_frames(link, 1'b0), reg_orbit);
endfunction

function string wrap_step_ages(int link);
  string text;
  text = "";
  for (int k = 0; k < wrap_steps(link); k++)
    text = {text, $sformatf(" %0d", pos_mod(pre_age_min[link][0] + k, reg_orbit))};
  return text;
endfunction

// Polls once per crossing while the engine runs. CAL_LAST and CAL_AGES of every link it
// finishes must show the predicted result, border, scan map and ages, and a link counts as
// wrapped when its oldest error-free age lies below its minimum age.
task wrap_watch(input linkset_t links, input int mode, input int target, input string where,
                output int wrapped);
  logic [31:0] status;
  logic [31:0] last;
  logic [31:0] ages;
  logic [31:0] again;
  linkset_t working;
  linkset_t seen;
  longint limit;
  int link;
  working = '0;
  seen = '0;
  wrapped = 0;
  limit = eng_start_edge + (eng_bound_xings(links) + 50) * CYC;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    reg_read(REG_CAL_LAST, last);
    reg_read(REG_CAL_AGES, ages);
    reg_read(REG_CAL_LAST, again);
    if (status[0] && int'(status[14:8]) < nl) working[int'(status[14:8])] = 1'b1;

    // CAL_LAST belongs to this run once the engine has been seen on its link and has left it
    link = int'(last[6:0]);
    if (last == again && link < nl && links[link] && working[link] && !seen[link] &&
        (!status[0] || int'(status[14:8]) != link)) begin
      seen[link] = 1'b1;
      predict_engine(link, mode, target);
      if (int'(last[10:8]) != pre_result[link][0] || int'(last[14:12]) != pre_border[link][0] ||
          int'(last[23:16]) != pre_map[link][0] || int'(ages[11:0]) != pre_age_min[link][0] ||
          int'(ages[27:16]) != pre_age_old[link][0])
        tb_error($sformatf("%s: link %0d: CAL_LAST %08h CAL_AGES %08h, expected %s, border %0d, map %02h, ages %0d..%0d",
                           where, link, last, ages, res_name(pre_result[link][0]), pre_border[link][0],
                           pre_map[link][0], pre_age_min[link][0], pre_age_old[link][0]));
      else if (pre_age_old[link][0] < pre_age_min[link][0]) wrapped++;
      $display("caleng: %s link %0d: CAL_LAST %08h, CAL_AGES %08h, step ages%s", where, link, last, ages,
               wrap_step_ages(link));
    end
    if (!status[0] || sys_edge > limit) break;
    eng_busy_edge = sys_edge;
    wait_xings(1);
  end
  eng_wait(links, where);
  for (int l = 0; l < nl; l++)
    if (links[l] && !seen[l]) tb_error($sformatf("%s: CAL_LAST never showed link %0d", where, l));
endtask

// Every BCID_OFS in turn as TRIG_AGE, so that the trigger uses every link once. No link may
// show a CRC or BCID error, whether it is used or not.
task wrap_check_ages(input string where);
  linkset_t group;
  int count;
  for (int age = 0; age < reg_orbit; age++) begin
    group = '0;
    count = 0;
    for (int l = 0; l < nl; l++) begin
      if (cfg_bofs[l] != age) continue;
      group[l] = 1'b1;
      count++;
    end
    if (count == 0) continue;
    checks_off();
    set_trig_age(age);
    wait_xings(2);
    clear_flags(all_links());
    log_point($sformatf("%s TRIG_AGE %0d", where, age));
    run_checked(2 * reg_orbit);
    for (int l = 0; l < nl; l++) begin
      if (group[l] && !tx_last_map[l])
        tb_error($sformatf("%s: link %0d with BCID_OFS %0d not in the used-link map", where, l, age));
      expect_flags(l, 4'h0, 4'hF, $sformatf("%s TRIG_AGE %0d", where, age));
    end
    $display("caleng: %s: TRIG_AGE %0d, %0d links used, no flag on any link", where, age, count);
  end
endtask

// PHY resets that move every link one word late, back, one word early and back, with the
// model checking the links at TRIG_AGE and no CRC or BCID flag on any link.
task wrap_moves(input string where);
  int moves[4] = '{1, 0, -1, 0};
  int start[MAX_LINKS];
  int used;
  bit ok;
  clear_flags(all_links());
  log_check(1'b1);
  foreach (moves[m]) begin
    log_point($sformatf("%s latency move %0d", where, moves[m]));
    for (int l = 0; l < nl; l++) start[l] = tb_rand(8);
    for (int t = 0; t < 8; t++) begin
      for (int l = 0; l < nl; l++) begin
        if (start[l] != t) continue;
        log_dc(l, 1'b1);
        phy_reset(l, phase_cal[l] + UI_PER_WORD * moves[m], 20 + tb_rand(200), tb_rand(17));
      end
      wait_xings(1);
    end
    wait_up(all_links(), 60, ok);
    if (!ok) tb_error($sformatf("%s: links not up again after latency move %0d", where, moves[m]));
    wait_xings(2);
    for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
    wait_xings(6);
    used = 0;
    for (int l = 0; l < nl; l++) begin
      if (cfg_bofs[l] != reg_trig_age) continue;
      used++;
      if (!tx_last_map[l])
        tb_error($sformatf("%s: link %0d not in the used-link map after latency move %0d", where, l, moves[m]));
    end
    $display("caleng: %s: latency move %0d words, %0d links used", where, moves[m], used);
  end
  log_check(1'b0);
  for (int l = 0; l < nl; l++) expect_flags(l, 4'h0, 4'h3, $sformatf("%s after the latency moves", where));
endtask

// ORBIT_LEN 16 and BC_LOAD 9, with labels chosen per link from the last error-free step
// (last) of its scan. In minimum-latency mode age_min = ORBIT_LEN - w with w = 1 + l mod last,
// so that age 0 falls on step w, anywhere from step 1 to the last one. In target mode TRIG_AGE
// is 1 and age_min = (1 - j) mod ORBIT_LEN with j = 2 + l mod (last - 2), so that age 0 falls
// on step j - 1 and the target on step j, at least one step short of the last.
task test_cal_wrap();
  int last[MAX_LINKS];
  int target;
  int wrapped;

  // phases off the word edges, where the prediction cannot tell which edge takes the pulse
  for (int l = 0; l < nl; l++) begin
    lk_phase[l] = tb_rand(UI_PER_XING);
    if (pulse_edge_open(l)) lk_phase[l] += 2;
  end
  bring_up(16, 9, tb_rand(11), 0, 1'b1);
  log_check(1'b0);
  for (int l = 0; l < nl; l++) begin
    phase_cal[l] = lk_phase[l];
    log_dc(l, 1'b1);
    predict_engine(l, 0, 0);
    last[l] = wrap_steps(l) - 1;
    if (last[l] < 3)
      tb_error($sformatf("link %0d phase %0d: scan of %0d error-free steps, too short for the wrap cases", l,
                         lk_phase[l], last[l] + 1));
  end

  // minimum latency, with the procedure of smp_tb_calib.svh over the same wrap first
  for (int l = 0; l < nl; l++) wrap_set_label(l, reg_orbit - 1 - l % last[l]);
  eng_cross_check(all_links(), "wrap procedure");
  log_point("engine minimum latency across the age wrap");
  eng_start(all_links(), 0);
  wrap_watch(all_links(), 0, 0, "wrap mode 0", wrapped);
  eng_check(all_links(), 0, 0, "wrap mode 0");
  $display("caleng: wrap mode 0: %0d of %0d links scanned across the age wrap", wrapped, nl);
  if (wrapped != nl) tb_error($sformatf("wrap mode 0: %0d of %0d links scanned across the age wrap", wrapped, nl));
  eng_operational(all_links(), cfg_bofs[0]);
  for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
  wrap_check_ages("wrap mode 0");
  set_trig_age(cfg_bofs[0]);
  wait_xings(2);
  wrap_moves("wrap mode 0");

  // target mode with TRIG_AGE below every age_min
  checks_off();
  target = 1;
  for (int l = 0; l < nl; l++) begin
    log_dc(l, 1'b1);
    wrap_set_label(l, pos_mod(target - 2 - l % (last[l] - 2), reg_orbit));
  end
  set_trig_age(target);
  wait_xings(4);
  log_point($sformatf("engine target %0d across the age wrap", target));
  eng_start(all_links(), 1);
  wrap_watch(all_links(), 1, target, "wrap mode 1", wrapped);
  eng_check(all_links(), 1, target, "wrap mode 1");
  $display("caleng: wrap mode 1: %0d of %0d links scanned across the age wrap", wrapped, nl);
  if (wrapped != nl) tb_error($sformatf("wrap mode 1: %0d of %0d links scanned across the age wrap", wrapped, nl));
  eng_operational(all_links(), target);
  for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
  wrap_check_ages("wrap mode 1");
  wrap_moves("wrap mode 1");
endtask
