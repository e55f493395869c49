// LINK CONFIGURATION AND ALIGNMENT REQUESTS THAT MEET

localparam int ST_ALIGN_BUSY = 4;
// Margin of a setting against both edges of its slot.
localparam longint MEET_MARGIN_FS = 64'd500_000;

int relock_link;  // link of the auto-realign trials
longint relock_edge;  // strobe edge at which the link came back on the line
int relock_request;  // cycle of its auto-realign request, counted from relock_edge
int relock_trials;
// Accepted writes with the request in their first access cycle, with it in their completing
// cycle, and stored at the strobe edge of the pulse
int relock_placed[3];
int relock_refused;
int second_pulses;

// SLOT OF A SETTING
// Age in crossings of the frame a setting reads long after a pulse at a strobe edge, and whether
// the read is clear of both edges of the slot: the end-of-frame word written before the end of
// cycle 0 and the next frame of the slot not started before the end of cycle 4.
function int setting_age(int link, int delay, int offset, output bit safe);
  int eof_pos;
  int position;
  int age;
  bit overlap;
  longint frame;
  eof_pos = (link < num_barrel) ? 3 : 5;
  age = predict_slot_age(link, delay, offset, 1'b0, overlap, position);
  frame = 16 - longint'(age);
  safe = slot_write_fs(link, frame, eof_pos) <= 16 * XING_FS + T_SYS_FS - MEET_MARGIN_FS &&
         slot_write_fs(link, frame + 8, 0) > 16 * XING_FS + 5 * T_SYS_FS + MEET_MARGIN_FS;
  return age;
endfunction

function int setting_bcid_ofs(int link, int age);
  return pos_mod(age + lk_label[link], reg_orbit);
endfunction

function logic [31:0] setting_word(int link, int delay, int offset, int bofs);
  return {4'h0, 12'(bofs), 5'h0, 3'(offset), 1'b0, 3'(delay), 2'b00, cfg_auto[link], cfg_mask[link]};
endfunction

// Two settings A and B of one age, with their delays on either side of the write-side border.
// A pulse that mixes the delay of one with the offset of the other then reads another age or a
// torn slot, and the mix of the delay of B with the offset of A is clear of both slot edges,
// because a write stored at the strobe edge of its pulse runs on it. A is the given setting if
// that is possible.
function bit setting_pair(int link, int keep_delay, int keep_offset, output int set_a[2], output int set_b[2]);
  int age_a;
  int age_b;
  int age_ab;
  int age_ba;
  bit safe_a;
  bit safe_b;
  bit safe_ab;
  bit safe_ba;
  for (int pass = 0; pass < 2; pass++) begin
    for (int da = 0; da < 8; da++) begin
      for (int oa = 0; oa < 8; oa++) begin
        if (pass == 0 && (da != keep_delay || oa != keep_offset)) continue;
        age_a = setting_age(link, da, oa, safe_a);
        if (!safe_a) continue;
        for (int db = 0; db < 8; db++) begin
          for (int ob = 0; ob < 8; ob++) begin
            if (db == da || ob == oa) continue;
            age_b = setting_age(link, db, ob, safe_b);
            age_ab = setting_age(link, da, ob, safe_ab);
            age_ba = setting_age(link, db, oa, safe_ba);
            if (!safe_b || age_b != age_a || !safe_ba || age_ba == age_a) continue;
            if (safe_ab && (age_ab == age_a || age_ab == age_ba)) continue;
            set_a = '{da, oa};
            set_b = '{db, ob};
            return 1'b1;
          end
        end
      end
    end
  end
  return 1'b0;
endfunction

// CHECK OF THE LOADED SETTING
// The link must come up, latch at the next BCR a good frame of the age of the setting that the
// pulse loaded, and run without a CRC, BCID, receive or down flag, with BCID_OFS written for that
// age.
task check_loaded_setting(input int link, input int delay, input int offset, input string where);
  logic [31:0] data;
  logic [3:0] flags;
  bit ok;
  bit safe;
  int age;
  age = setting_age(link, delay, offset, safe);
  if (!safe) tb_error($sformatf("%s: link %0d setting %0d/%0d is not clear of the slot edges", where, link, delay,
                                offset));
  wait_up(single(link), 40, ok);
  if (!ok) tb_error($sformatf("%s: link %0d not up after its pulse", where, link));
  wait_xings(2);
  reg_write(lnk_addr(link, LNK_STICKY), 32'hF);
  wait_bcr_latch(ok);
  if (!ok) tb_error($sformatf("%s: no BCR", where));
  reg_read(lnk_addr(link, LNK_BCID), data);
  if (!data[16] || !data[12] || frame_age(int'(data[11:0])) != setting_bcid_ofs(link, age))
    tb_error($sformatf("%s: link %0d latched BCID %0d (FRAME_OK %0d), WR_DELAY %0d RD_OFFSET %0d reads %0d", where,
                       link, data[11:0], data[12], delay, offset,
                       pos_mod(reg_bc_load - setting_bcid_ofs(link, age), reg_orbit)));
  read_sticky(link, flags);
  if (flags != 0) tb_error($sformatf("%s: link %0d LNK_STICKY %04b on the loaded setting", where, link, flags));
  read_status(link, data);
  if (!data[ST_UP]) tb_error($sformatf("%s: link %0d LNK_STATUS %03h", where, link, data[8:0]));
  $display("meet: %s: link %0d runs on WR_DELAY %0d RD_OFFSET %0d, age %0d", where, link, delay, offset, age);
endtask

task expect_link_cfg(input int link, input string where);
  logic [31:0] data;
  reg_read(lnk_addr(link, LNK_CFG), data);
  if (data != setting_word(link, cfg_delay[link], cfg_offset[link], cfg_bofs[link]))
    tb_error($sformatf("%s: link %0d LNK_CFG %08h, expected %08h", where, link, data,
                       setting_word(link, cfg_delay[link], cfg_offset[link], cfg_bofs[link])));
endtask

// The RD_OFFSET that LNK_CFG holds reaches the read pointer with a second pulse from software.
task second_pulse(input int link, input string where);
  bit safe;
  bit slverr;
  cfg_bofs[link] = setting_bcid_ofs(link, setting_age(link, cfg_delay[link], cfg_offset[link], safe));
  reg_write_status(lnk_addr(link, LNK_CFG), setting_word(link, 0, 0, cfg_bofs[link]), 4'hC, slverr);
  if (slverr) tb_error($sformatf("%s: BCID_OFS write refused", where));
  align_links(single(link));
  check_loaded_setting(link, cfg_delay[link], cfg_offset[link], {where, ", second pulse"});
  second_pulses++;
endtask

// SOFTWARE REQUEST AND AN RD_OFFSET WRITE AROUND THE STROBE EDGE OF ITS PULSE
// LNK_CMD.ALIGN completes in cycle 2, so its pulse is issued at the next strobe edge. The LNK_CFG
// write keeps WR_DELAY and completes in cycle 9 or 10 before that edge or in cycle 0 after it.
// Only the write of cycle 9 is held in cycle 10 and loaded by the pulse.
task offset_write_at_strobe(input int link, input int other_offset);
  int cycles[3] = '{10, 9, 0};
  int offsets[2];
  int old_offset;
  int loaded;
  longint strobe;
  longint complete;
  bit safe;
  bit slverr;
  offsets = '{other_offset, cfg_offset[link]};
  foreach (cycles[i]) begin
    old_offset = cfg_offset[link];
    cfg_offset[link] = (old_offset == offsets[0]) ? offsets[1] : offsets[0];
    loaded = (cycles[i] == 9) ? cfg_offset[link] : old_offset;
    cfg_bofs[link] = setting_bcid_ofs(link, setting_age(link, cfg_delay[link], loaded, safe));
    wait_cycle(0);
    strobe = sys_edge + CYC;
    reg_write(lnk_addr(link, LNK_CMD), 32'h1);
    log_line($sformatf("pulse %0d %0d %0d", now_fs(), strobe, link));
    wait_cycle(pos_mod(cycles[i] - 2, 11));
    reg_write_status(lnk_addr(link, LNK_CFG), setting_word(link, cfg_delay[link], cfg_offset[link], cfg_bofs[link]),
                     4'hE, slverr);
    if (slverr) tb_error($sformatf("link %0d: RD_OFFSET write refused", link));
    complete = (cycles[i] == 0) ? strobe : strobe - CYC + longint'(cycles[i]);
    if (sys_edge - 1 != complete)
      tb_error($sformatf("link %0d: LNK_CFG write completed at edge %0d, not %0d", link, sys_edge - 1, complete));
    expect_link_cfg(link, "software request");
    check_loaded_setting(link, cfg_delay[link], loaded,
                         $sformatf("software request, RD_OFFSET %0d to %0d completing in cycle %0d", old_offset,
                                   cfg_offset[link], cycles[i]));
    if (loaded != cfg_offset[link]) second_pulse(link, $sformatf("software request, cycle %0d", cycles[i]));
  end
endtask

// AUTO-REALIGN REQUEST IN A CHOSEN CYCLE
// The link goes idle until it has lost lock and is neither up nor busy, then comes back on the
// line at a strobe edge. It locks at the same point of the crossing every time, and auto-realign
// requests its pulse in one cycle of that crossing, which locate_request finds.
task relock(input int link);
  logic [31:0] status;
  bit quiet;
  lk_idle[link] = 1'b1;
  wait_xings(3);
  quiet = 1'b0;
  for (int i = 0; i < 40 && !quiet; i++) begin
    read_status(link, status);
    quiet = !status[ST_LOCK] && !status[ST_ALIGN_BUSY] && !status[ST_UP];
    if (!quiet) wait_xings(1);
  end
  if (!quiet) tb_error($sformatf("link %0d idle but LNK_STATUS %03h", link, status[8:0]));
  wait_xings(2);
  wait_cycle(0);
  lk_idle[link] = 1'b0;
  relock_edge = sys_edge;
endtask

// ALIGN_BUSY is sampled at the end of the first access cycle of a read and is set from the cycle
// after the request is raised. Reads three cycles apart, started one cycle later in each of three
// relocks, take every cycle, and the request is raised in the last cycle that reads ALIGN_BUSY
// clear before the first that reads it set.
task locate_request(input int link, output bit found);
  logic [31:0] status;
  int busy_first;
  bit seen[int];  // ALIGN_BUSY by cycle from the resume edge
  int at;
  bit up;
  busy_first = 1 << 30;
  for (int pass = 0; pass < 3; pass++) begin
    relock(link);
    while (sys_edge < relock_edge + 10 + longint'(pass)) @(posedge vif.clk_sys);
    for (int j = 0; j < 30; j++) begin
      read_status(link, status);
      at = int'(sys_edge - 2 - relock_edge);
      seen[at] = status[ST_ALIGN_BUSY];
      if (status[ST_ALIGN_BUSY] && at < busy_first) busy_first = at;
    end
    wait_up(single(link), 40, up);
    if (!up) tb_error($sformatf("link %0d not up after a relock", link));
  end
  relock_request = busy_first - 1;
  found = busy_first < (1 << 30) && seen.exists(relock_request) && !seen[relock_request];
  foreach (seen[c]) begin
    if (c <= relock_request && seen[c] || c > relock_request && c < relock_request + 22 && !seen[c]) found = 1'b0;
  end
  $display("meet: link %0d phase %0d UI requests its pulse %0d cycles after it resumes, in cycle %0d", link,
           lk_phase[link], relock_request, relock_request % 11);
  if (!found)
    tb_error($sformatf("link %0d: no single cycle of the auto-realign request in %0d reads", link, seen.size()));
endtask

// One relock with an LNK_CFG write of the setting given, whose first access cycle is shift cycles
// after the request. The write is refused only if ALIGN_BUSY is set in its first access cycle,
// that is if the request came before it. An accepted write gives the pulse its WR_DELAY, and its
// RD_OFFSET if it is stored before cycle 10 of the crossing that ends with the pulse.
task relock_trial(input int link, input int shift, input int delay, input int offset, input string where);
  longint first;
  longint request;
  longint strobe;
  int old_delay;
  int old_offset;
  int use_delay;
  int use_offset;
  int bofs;
  bit accept;
  bit slverr;
  bit safe;
  relock_trials++;
  old_delay = cfg_delay[link];
  old_offset = cfg_offset[link];
  accept = shift <= 0;
  relock(link);
  request = relock_edge + longint'(relock_request);
  strobe = ((request + 2 + CYC - 1) / CYC) * CYC;
  first = request + longint'(shift);
  use_delay = accept ? delay : old_delay;
  use_offset = (accept && first + 2 <= strobe - 1) ? offset : old_offset;
  bofs = setting_bcid_ofs(link, setting_age(link, delay, use_offset, safe));
  while (sys_edge < first - 1) @(posedge vif.clk_sys);
  reg_write_status(lnk_addr(link, LNK_CFG), setting_word(link, delay, offset, bofs), 4'hF, slverr);
  if (sys_edge - 2 != first)
    tb_error($sformatf("%s: first access cycle at edge %0d, not %0d", where, sys_edge - 2, first));
  if (slverr != !accept)
    tb_error($sformatf("%s: write with its first access cycle %0d cycles after the request: PSLVERR %0d", where, shift,
                       slverr));
  if (!slverr) begin
    cfg_delay[link] = delay;
    cfg_offset[link] = offset;
    cfg_bofs[link] = bofs;
  end
  if (!accept) relock_refused++;
  else if (shift == 0) relock_placed[0]++;
  else if (shift == -1) relock_placed[1]++;
  if (accept && use_offset != offset) relock_placed[2]++;
  expect_link_cfg(link, where);
  check_loaded_setting(link, use_delay, use_offset,
                       $sformatf("%s, write %0d cycles after the request in cycle %0d, pulse at edge %0d", where,
                                 shift, request % CYC, strobe));
  if (use_offset != cfg_offset[link]) second_pulse(link, where);
endtask

// Settings for the link at its phase, A running with the BCID_OFS of TRIG_AGE, and A at minimum
// latency where the pair allows it.
task pair_setup(input int link, output int set_a[2], output int set_b[2]);
  bit safe;
  predict_engine(link, 0, 0);
  if (!setting_pair(link, pre_delay[link][0], pre_offset[link][0], set_a, set_b))
    tb_error($sformatf("link %0d phase %0d UI: no pair of settings tells WR_DELAY and RD_OFFSET apart", link,
                       lk_phase[link]));
  lk_label[link] = pos_mod(reg_trig_age - setting_age(link, set_a[0], set_a[1], safe), reg_orbit);
  cfg_delay[link] = set_a[0];
  cfg_offset[link] = set_a[1];
  cfg_bofs[link] = reg_trig_age;
  lnk_cfg_apply(link);
  align_links(single(link));
  check_loaded_setting(link, set_a[0], set_a[1], "setting A");
  $display("meet: link %0d phase %0d UI: A is WR_DELAY %0d RD_OFFSET %0d, B is WR_DELAY %0d RD_OFFSET %0d", link,
           lk_phase[link], set_a[0], set_a[1], set_b[0], set_b[1]);
endtask

// Phase near the given one at which a pair of settings exists, for a PHY reset.
function int pair_phase_near(int link, int phase);
  int keep;
  int candidate;
  int set_a[2];
  int set_b[2];
  int steps[7] = '{0, 2, -2, 4, -4, 6, -6};
  keep = lk_phase[link];
  foreach (steps[i]) begin
    candidate = pos_mod(phase + steps[i], UI_PER_XING);
    if (pos_mod(candidate, UI_PER_WORD) < 2) continue;
    lk_phase[link] = candidate;
    if (setting_pair(link, -1, -1, set_a, set_b)) begin
      lk_phase[link] = keep;
      return candidate;
    end
  end
  lk_phase[link] = keep;
  return -1;
endfunction

// PHY resets move the link until its auto-realign request falls into the cycle given.
task move_request(input int link, input int cycle, output int set_a[2], output int set_b[2]);
  int phase;
  int shift;
  bit found;
  for (int move = 0; move < 4 && relock_request % 11 != cycle; move++) begin
    shift = pos_mod(cycle - relock_request, 11);
    if (shift > 5) shift -= 11;
    phase = pair_phase_near(link, lk_phase[link] + (shift * UI_PER_XING + ((shift < 0) ? -5 : 5)) / 11);
    if (phase < 0) begin
      tb_error($sformatf("link %0d: no phase with a pair of settings moves the request to cycle %0d", link, cycle));
      break;
    end
    log_point($sformatf("auto-realign link at phase %0d", phase));
    phy_reset(link, phase, 40, 0);
    wait_xings(4);
    pair_setup(link, set_a, set_b);
    locate_request(link, found);
  end
  if (relock_request % 11 != cycle)
    tb_error($sformatf("link %0d: auto-realign request not moved into cycle %0d", link, cycle));
endtask

task test_meet_link();
  int offset_link;
  int set_a[2];
  int set_b[2];
  int offset;
  int age;
  int moved[2];
  bit safe;
  bit found;
  offset_link = num_barrel - 2;
  relock_link = nl - 5;
  moved = '{offset_link, relock_link};
  random_phases(1'b1);
  lk_phase[offset_link] = 20 * tb_rand(8) + 4 + tb_rand(13);
  lk_phase[relock_link] = 20 * tb_rand(8) + 4 + tb_rand(13);
  for (int tries = 0; tries < 8; tries++) begin
    if (pair_phase_near(relock_link, lk_phase[relock_link]) == lk_phase[relock_link]) break;
    lk_phase[relock_link] = pos_mod(lk_phase[relock_link] + UI_PER_WORD, UI_PER_XING);
  end
  bring_up(16, 0, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  eng_hand_config(all_links(), 0, 0);
  run_checked(10);

  // software request with the RD_OFFSET write around the strobe edge
  log_point("software request and RD_OFFSET write");
  log_dc(offset_link, 1'b1);
  offset = cfg_offset[offset_link];
  void'(setting_age(offset_link, cfg_delay[offset_link], pos_mod(offset - 1, 8), safe));
  offset_write_at_strobe(offset_link, safe ? pos_mod(offset - 1, 8) : pos_mod(offset + 1, 8));

  // auto-realign request in the middle of a crossing, with writes around it
  log_point("auto-realign request and WR_DELAY write");
  log_dc(relock_link, 1'b1);
  reg_write(REG_LINK_CFG, 32'd1);
  pair_setup(relock_link, set_a, set_b);
  locate_request(relock_link, found);
  if (relock_request % 11 < 2 || relock_request % 11 > 7) move_request(relock_link, 4, set_a, set_b);
  relock_trial(relock_link, 1, set_b[0], set_b[1], "refused");
  relock_trial(relock_link, 0, set_b[0], set_b[1], "request in the first access cycle");
  relock_trial(relock_link, -1, set_a[0], set_a[1], "request in the completing cycle");

  // request in cycle 9, where a write whose first access cycle is the request cycle is stored at
  // the strobe edge of the pulse
  move_request(relock_link, 9, set_a, set_b);
  relock_trial(relock_link, 1, set_b[0], set_b[1], "refused in cycle 10");
  relock_trial(relock_link, 0, set_b[0], set_b[1], "stored at the strobe edge of the pulse");
  relock_trial(relock_link, -1, set_a[0], set_a[1], "stored in cycle 9 before the pulse");
  relock_trial(relock_link, -2, set_b[0], set_b[1], "stored in cycle 8 before the pulse");
  reg_write(REG_LINK_CFG, 32'd4);

  // both links back in the trigger at minimum latency and checked by the model
  log_point("after the meetings");
  foreach (moved[i]) begin
    predict_engine(moved[i], 0, 0);
    cfg_delay[moved[i]] = pre_delay[moved[i]][0];
    cfg_offset[moved[i]] = pre_offset[moved[i]][0];
    cfg_bofs[moved[i]] = reg_trig_age;
    age = setting_age(moved[i], cfg_delay[moved[i]], cfg_offset[moved[i]], safe);
    lk_label[moved[i]] = pos_mod(reg_trig_age - age, reg_orbit);
    lnk_cfg_apply(moved[i]);
    align_links(single(moved[i]));
    check_loaded_setting(moved[i], cfg_delay[moved[i]], cfg_offset[moved[i]], "back in the trigger");
  end
  clear_flags(all_links());
  log_dc(offset_link, 1'b0);
  log_dc(relock_link, 1'b0);
  run_checked(20);
  for (int l = 0; l < nl; l++) begin
    expect_flags(l, 4'h0, 4'hF, "after the meetings");
    if (!tx_last_map[l]) tb_error($sformatf("link %0d not in the used-link map after the meetings", l));
  end
  $display("meet: %0d relocks, %0d writes refused, %0d with the request in the first access cycle, %0d in the %s",
           relock_trials, relock_refused, relock_placed[0], relock_placed[1], "completing cycle");
  $display("meet: %0d writes stored at the strobe edge of their pulse, %0d second pulses", relock_placed[2],
           second_pulses);
  if (relock_refused < 2 || relock_placed[0] < 2 || relock_placed[1] < 2 || relock_placed[2] == 0)
    tb_error("a placement of the auto-realign request was not reached");
endtask

// SOFTWARE REQUESTS AND WRITES TO A LINK UNDER CALIBRATION

// Waits until the engine works on step step of the link. With quiet set it waits further until
// the pulse of the step is no longer busy and the next BCR is at least four crossings away at
// ORBIT_LEN 16, so that the engine waits for that BCR and writes nothing. With quiet clear it
// waits until the pulse of the step is busy.
task wait_engine_step(input int link, input int step, input bit quiet, input string what);
  logic [31:0] status;
  logic [31:0] cal;
  longint since;
  bit found;
  found = 1'b0;
  forever begin
    reg_read(REG_CAL_STATUS, cal);
    if (!cal[0] || int'(cal[14:8]) > link || int'(cal[14:8]) == link && int'(cal[19:16]) > step) break;
    if (int'(cal[14:8]) == link && int'(cal[19:16]) == step) begin
      read_status(link, status);
      since = (sys_edge - ttc_last_bcr) / CYC;
      if (!quiet && status[ST_ALIGN_BUSY] || quiet && !status[ST_ALIGN_BUSY] && since >= 7 && since <= 11) begin
        found = 1'b1;
        break;
      end
    end
    repeat (4) @(posedge vif.clk_sys);
  end
  if (!found) tb_error($sformatf("%s: engine never seen in step %0d of link %0d", what, step, link));
  else $display("meet: %s in step %0d of link %0d, %0d crossings after a BCR", what, step, link, since);
endtask

// Waits, in the scan of the link, for the write of its final settings (RD_OFFSET back at the
// minimum-latency offset after an older offset was read in a later scan step) and writes
// BCID_OFS right after it, while the engine waits for the final pulse.
task write_after_final(input int link, input int offset_min, input int bofs, output bit placed);
  logic [31:0] cal;
  logic [31:0] data;
  bit older;
  bit slverr;
  placed = 1'b0;
  older = 1'b0;
  log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), link, 32'h0, 32'h0));
  forever begin
    reg_read(REG_CAL_STATUS, cal);
    if (!cal[0] || int'(cal[14:8]) > link) break;
    if (int'(cal[14:8]) != link || int'(cal[19:16]) < 9) continue;
    reg_read(lnk_addr(link, LNK_CFG), data);
    if (int'(data[10:8]) != offset_min) older = 1'b1;
    if (!older || int'(data[10:8]) != offset_min) continue;
    reg_write_status(lnk_addr(link, LNK_CFG), {4'h0, 12'(bofs), 16'h0}, 4'hC, slverr);
    if (slverr) tb_error($sformatf("link %0d: BCID_OFS write after the final settings refused", link));
    reg_read(REG_CAL_RESULT + 16'(4 * link), data);
    placed = data[2:0] == 3'(RES_PENDING);
    $display("meet: BCID_OFS write after the final settings of link %0d in step %0d, CAL_RESULT %s", link,
             cal[19:16], res_name(int'(data[2:0])));
    break;
  end
  if (!placed) tb_error($sformatf("link %0d: BCID_OFS write not placed after the final settings of the engine", link));
endtask

task test_meet_link_cal();
  linkset_t selected;
  linkset_t others;
  linkset_t disturbed;
  logic [31:0] data;
  logic [31:0] want;
  logic [31:0] care;
  int picks[5];
  int asked;  // software pulses
  int written;  // written by software under calibration
  int swept;  // under calibration at ALIGN_ALL
  int result;
  int bofs;
  int code;
  int frame;
  bit failed;
  bit found;
  bit slverr;
  picks = '{1, 5, num_barrel + 2, num_barrel + 6, num_barrel + 11};
  asked = picks[1];
  written = picks[2];
  swept = picks[3];
  selected = '0;
  foreach (picks[i]) selected[picks[i]] = 1'b1;
  disturbed = single(asked) | single(swept);
  others = all_links() & ~selected;
  random_phases(1'b1);
  foreach (picks[i]) lk_phase[picks[i]] = 20 * tb_rand(8) + 2 + tb_rand(17);
  bring_up(16, 0, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  eng_hand_config(others, 0, 0);
  for (int l = 0; l < nl; l++) log_dc(l, selected[l]);
  foreach (picks[i]) begin
    predict_engine(picks[i], 0, 0);
    if (pre_result[picks[i]][0] != RES_DONE)
      tb_error($sformatf("link %0d phase %0d: prediction %s", picks[i], lk_phase[picks[i]],
                         res_name(pre_result[picks[i]][0])));
  end
  $display("meet: links %0d %0d %0d %0d %0d calibrated, ALIGN to %0d, LNK_CFG writes to %0d, ALIGN_ALL while on %0d",
           picks[0], picks[1], picks[2], picks[3], picks[4], asked, written, swept);

  // one run with every meeting
  log_point("requests and writes during a run");
  eng_start(selected, 0);
  wait_engine_step(asked, 3, 1'b0, "LNK_CMD.ALIGN while the pulse of the step is busy");
  align_links(single(asked));
  wait_engine_step(asked, 5, 1'b1, "LNK_CMD.ALIGN while the engine waits for the BCR");
  align_links(single(asked));
  wait_engine_step(asked, 9, 1'b0, "LNK_CMD.ALIGN in the scan while the pulse of the step is busy");
  align_links(single(asked));

  // byte 0 in a write-side step, after the pulse of the step was taken: MASK, AUTO and WR_DELAY
  wait_engine_step(written, 2, 1'b1, "LNK_CFG write of MASK, AUTO and WR_DELAY");
  log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), written, 32'h0, 32'h0));
  cfg_auto[written] = !cfg_auto[written];
  want = {25'h0, 3'd5, 2'b00, cfg_auto[written], 1'b1};
  reg_write_status(lnk_addr(written, LNK_CFG), want, 4'h1, slverr);
  if (slverr) tb_error($sformatf("link %0d: LNK_CFG write under calibration refused", written));
  reg_read(lnk_addr(written, LNK_CFG), data);
  if (data[7:0] != want[7:0])
    tb_error($sformatf("link %0d: LNK_CFG %08h after a write of byte 0 with %02h under calibration", written, data,
                       want[7:0]));
  log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), written, 32'h0, 32'h0));
  bofs = pos_mod(pre_bofs[written][0] + 3, reg_orbit);
  write_after_final(written, pre_offset_min[written][0], bofs, found);

  wait_engine_step(swept, 6, 1'b1, "CMD.ALIGN_ALL while the engine waits for the BCR");
  align_links(all_links());
  eng_wait(selected, "requests and writes during a run");

  // undisturbed links as predicted, the written link with the fields that software wrote last
  failed = 1'b0;
  foreach (picks[i]) begin
    reg_read(REG_CAL_RESULT + 16'(4 * picks[i]), data);
    result = int'(data[2:0]);
    if (result != RES_DONE) failed = 1'b1;
    if (disturbed[picks[i]]) begin
      // the engine never writes AUTO, and the model takes the rest as read
      log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), picks[i], 32'h0, 32'h0));
      reg_read(lnk_addr(picks[i], LNK_CFG), data);
      log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), picks[i], {data[31:2], cfg_auto[picks[i]], data[0]},
                         32'h0000_0002));
      reg_read(lnk_addr(picks[i], LNK_CFG), data);
      $display("meet: disturbed link %0d ends %s with LNK_CFG %08h", picks[i], res_name(result), data);
      if (result == RES_NONE || result == RES_PENDING)
        tb_error($sformatf("link %0d: CAL_RESULT %s after the run", picks[i], res_name(result)));
      cfg_mask[picks[i]] = data[0];
      cfg_delay[picks[i]] = int'(data[6:4]);
      cfg_offset[picks[i]] = int'(data[10:8]);
      cfg_bofs[picks[i]] = int'(data[27:16]);
      continue;
    end
    eng_expect[picks[i]] = -1;
    eng_expect_cfg(picks[i], 0, want, care);
    if (picks[i] == written) want[27:16] = 12'(bofs);
    log_line($sformatf("calcfg %0d %0d %08h %08h", now_fs(), picks[i], want, care));
    reg_read(lnk_addr(picks[i], LNK_CFG), data);
    if (result != RES_DONE || ((data ^ want) & care) != 0)
      tb_error($sformatf("link %0d: %s with LNK_CFG %08h, expected DONE with %08h", picks[i], res_name(result), data,
                         want));
    cfg_mask[picks[i]] = want[0];
    cfg_delay[picks[i]] = int'(want[6:4]);
    cfg_offset[picks[i]] = int'(want[10:8]);
    cfg_bofs[picks[i]] = int'(want[27:16]);
    $display("meet: link %0d ends %s with LNK_CFG %08h", picks[i], res_name(result), data);
  end
  reg_read(REG_CAL_STICKY, data);
  if (data[1:0] != {failed, 1'b1})
    tb_error($sformatf("CAL_STICKY %0b, expected DONE 1 and FAILED %0d", data[1:0], failed));
  reg_read(REG_CAL_LAST, data);
  if (int'(data[6:0]) != picks[4] || int'(data[10:8]) != RES_DONE || int'(data[14:12]) != pre_border[picks[4]][0] ||
      int'(data[23:16]) != pre_map[picks[4]][0])
    tb_error($sformatf("CAL_LAST %08h, expected link %0d DONE border %0d map %02h", data, picks[4],
                       pre_border[picks[4]][0], pre_map[picks[4]][0]));

  // the disturbed links calibrated again, the written link back on its own BCID_OFS
  log_point("disturbed links calibrated again");
  eng_run(disturbed, 0, "recalibration");
  eng_check(disturbed, 0, 0, "recalibration");
  cfg_bofs[written] = pre_bofs[written][0];
  lnk_cfg_apply(written);
  eng_operational(selected, eng_common_age);
  clear_counts(selected);
  for (int l = 0; l < nl; l++) log_dc(l, 1'b0);
  run_checked(20);
  foreach (picks[i]) begin
    expect_flags(picks[i], 4'h0, 4'hF, "after the run");
    read_counts(picks[i], code, frame);
    if (code != 0 || frame != 0)
      tb_error($sformatf("link %0d counts %0d code and %0d frame errors after the run", picks[i], code, frame));
    if (!tx_last_map[picks[i]]) tb_error($sformatf("link %0d not in the used-link map after the run", picks[i]));
  end
  for (int l = 0; l < nl; l++) if (others[l]) expect_flags(l, 4'h0, 4'hF, "unselected link after the run");
endtask
