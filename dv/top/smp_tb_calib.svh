// Link alignment through the registers, as software runs it. A calibration engine is
// checked against these results.

// RESULT CODES
localparam int CAL_DONE = 0;
localparam int CAL_NO_WINDOW = 1;
localparam int CAL_NO_BCID_CHANGE = 2;
localparam int CAL_TARGET_OUTSIDE = 3;
localparam int CAL_LINK_ERRORS = 4;
localparam int CAL_NO_BCR = 5;

int cal_retries = 3;  // repeats of an invalid step
int cal_settle = 10;  // crossings from the pulse until every slot was rewritten
int cal_observe = 6;  // crossings of error counting per offset
int cal_result[MAX_LINKS];
int cal_sample[MAX_LINKS][8];  // latched BCID per WR_DELAY step
int cal_change[MAX_LINKS];  // step c of the BCID change
int cal_age_min[MAX_LINKS];
int cal_offset_min[MAX_LINKS];
int cal_age_old[MAX_LINKS];  // oldest error-free age of the raw window
int cal_scan_age[MAX_LINKS][8];
bit cal_scan_ok[MAX_LINKS][8];
int cal_invalid_steps;  // steps repeated because a sample was invalid
longint cal_pulse_xing[MAX_LINKS][9];  // per WR_DELAY step, then the minimum-latency step
longint cal_latch_xing[MAX_LINKS][9];
longint step_pulse_xing;
longint step_latch_xing;
int cal_step_index;
int cal_attempt;

// FAULTS INJECTED INTO THE FIRST ATTEMPT OF A STEP
int cal_fault;
int cal_ref_bcid[MAX_LINKS][8];
int cal_damaged_latches;

function string cal_result_name(int code);
  case (code)
    CAL_DONE: return "done";
    CAL_NO_WINDOW: return "no window";
    CAL_NO_BCID_CHANGE: return "no BCID change";
    CAL_TARGET_OUTSIDE: return "target outside window";
    CAL_LINK_ERRORS: return "link errors";
    default: return "no BCR";
  endcase
endfunction

function int frame_age(int bcid);
  return pos_mod(reg_bc_load - bcid, reg_orbit);
endfunction

// One step: pulse, settle, wait for a BCR, read the latched BCID of every link in the set.
task cal_step(input linkset_t links, output int bcid[MAX_LINKS], output bit valid[MAX_LINKS],
              output bit no_bcr);
  linkset_t flagged;
  logic [31:0] data;
  logic [3:0] flags;
  bit ok;
  bit bcr_phase;
  align_links(links);
  step_pulse_xing = last_pulse_strobe / CYC;
  wait_xings(cal_settle);
  clear_flags(links);
  if (cal_fault != 0 && cal_attempt == 0) cal_inject(links);
  wait_bcr_latch(ok);
  step_latch_xing = (ttc_last_bcr + 1 + longint'(ttc_phase)) / CYC;
  no_bcr = !ok;
  for (int l = 0; l < nl; l++) valid[l] = 1'b0;
  if (!ok) return;
  reg_read(REG_STICKY, data);
  bcr_phase = data[0];
  read_linkset(REG_LINK_FLAGGED, flagged);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    reg_read(lnk_addr(l, LNK_BCID), data);
    bcid[l]  = int'(data[11:0]);
    valid[l] = data[16] && data[12] && !bcr_phase;
    if (cal_fault != 0 && cal_attempt == 0 && cal_step_index != 5 &&
        !lk_clean[l][cal_ref_bcid[l][cal_step_index]]) begin
      cal_damaged_latches++;
      if (data[12]) tb_error($sformatf("link %0d: latched frame damaged but FRAME_OK set", l));
    end
    if (flagged[l]) begin
      read_sticky(l, flags);
      if (flags[STK_RX] || flags[STK_DOWN]) valid[l] = 1'b0;
    end
    if (!valid[l]) cal_invalid_steps++;
  end
endtask

// Bursts over the frame latched at the coming BCR, a link reset and a BCR in a wrong cycle.
task cal_inject(input linkset_t links);
  longint bcr_edge;
  longint latch_fs;
  bcr_edge = sys_edge;
  while (bcr_edge % CYC != 10 - longint'(ttc_phase) ||
         (bcr_edge / CYC) % longint'(orbit_len) != longint'(orbit_len) - 1)
    bcr_edge++;
  latch_fs = sys_edge_fs(bcr_edge + 1 + longint'(ttc_phase));
  for (int l = 0; l < nl; l++) begin
    if (!links[l] || (l + cal_step_index) % 3 != 0) continue;
    lk_burst_len[l] = 24;
    lk_burst_fs[l]  = latch_fs - 9 * XING_FS / 2;
  end
  if (cal_step_index == 3 && links[1]) begin
    lk_rst_edges[1] = 4;
    lk_rst_req[1]++;
  end
  if (cal_step_index == 5) ttc_force_bcr = (sys_edge / CYC + 1) * CYC + 4;
endtask

// Step with repeats; links still without a valid sample end with a result code.
task cal_step_retry(input linkset_t links, output int bcid[MAX_LINKS], output linkset_t done);
  linkset_t pending;
  int sample[MAX_LINKS];
  bit valid[MAX_LINKS];
  bit no_bcr;
  pending = links;
  done = '0;
  for (int attempt = 0; attempt <= cal_retries && pending != 0; attempt++) begin
    cal_attempt = attempt;
    cal_step(pending, sample, valid, no_bcr);
    for (int l = 0; l < nl; l++) begin
      if (!pending[l]) continue;
      if (no_bcr) begin
        cal_result[l] = CAL_NO_BCR;
        pending[l] = 1'b0;
      end else if (valid[l]) begin
        bcid[l] = sample[l];
        done[l] = 1'b1;
        cal_pulse_xing[l][cal_step_index] = step_pulse_xing;
        cal_latch_xing[l][cal_step_index] = step_latch_xing;
        pending[l] = 1'b0;
      end
    end
  end
  for (int l = 0; l < nl; l++) if (pending[l]) cal_result[l] = CAL_LINK_ERRORS;
endtask

// WRITE SIDE: sweep WR_DELAY with RD_OFFSET 4, store (c + 4) mod 8
task cal_write_side(input linkset_t links);
  linkset_t active;
  linkset_t done;
  int bcid[MAX_LINKS];
  active = links;
  for (int l = 0; l < nl; l++) if (links[l]) cal_result[l] = CAL_DONE;
  for (int d = 0; d < 8; d++) begin
    cal_step_index = d;
    for (int l = 0; l < nl; l++) begin
      if (!active[l]) continue;
      cfg_delay[l]  = d;
      cfg_offset[l] = 4;
      cfg_auto[l]   = 1'b0;
      lnk_cfg_apply(l);
    end
    cal_step_retry(active, bcid, done);
    for (int l = 0; l < nl; l++) if (done[l]) cal_sample[l][d] = bcid[l];
    active = active & done;
  end
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    if (!active[l]) begin
      cfg_delay[l] = 4;
      continue;
    end
    cal_change[l] = 0;
    for (int d = 1; d < 8; d++) begin
      if (pos_mod(cal_sample[l][d] - cal_sample[l][0], reg_orbit) != 0) begin
        cal_change[l] = d;
        break;
      end
    end
    cfg_delay[l] = (cal_change[l] + 4) % 8;
  end
endtask

// READ SIDE, minimum latency: offset from the table, age from the latch, then confirm.
task cal_read_minlat(input linkset_t links);
  linkset_t active;
  linkset_t done;
  linkset_t flagged;
  logic [3:0] flags;
  int bcid[MAX_LINKS];
  active = '0;
  for (int l = 0; l < nl; l++) begin
    if (!links[l] || cal_result[l] != CAL_DONE) continue;
    active[l] = 1'b1;
    cfg_offset[l] = (cfg_delay[l] == 0) ? 6 : 5;
    cal_offset_min[l] = cfg_offset[l];
    lnk_cfg_apply(l);
  end
  cal_step_index = 8;
  cal_step_retry(active, bcid, done);
  for (int l = 0; l < nl; l++) begin
    if (!done[l]) continue;
    cal_age_min[l] = frame_age(bcid[l]);
    cfg_bofs[l] = cal_age_min[l];
    lnk_cfg_apply(l);
  end
  clear_flags(done);
  wait_xings(cal_observe);
  read_linkset(REG_LINK_FLAGGED, flagged);
  for (int l = 0; l < nl; l++) begin
    if (!done[l] || !flagged[l]) continue;
    read_sticky(l, flags);
    if (flags[STK_CRC] || flags[STK_BCID] || flags[STK_RX] || flags[STK_DOWN])
      cal_result[l] = CAL_NO_WINDOW;
  end
endtask

// READ SIDE, scan of all offsets for the raw window
task cal_read_scan(input linkset_t links);
  linkset_t active;
  linkset_t done;
  linkset_t flagged;
  logic [3:0] flags;
  int bcid[MAX_LINKS];
  int keep_retries;
  int offset;
  active = '0;
  for (int l = 0; l < nl; l++) if (links[l] && cal_result[l] == CAL_DONE) active[l] = 1'b1;
  keep_retries = cal_retries;
  cal_retries = 1;
  for (int o = 0; o < 8; o++) begin
    for (int l = 0; l < nl; l++) begin
      if (!active[l]) continue;
      cfg_offset[l] = o;
      lnk_cfg_apply(l);
    end
    cal_step_index = 8;
    cal_step_retry(active, bcid, done);
    for (int l = 0; l < nl; l++) begin
      if (!active[l]) continue;
      cal_scan_ok[l][o] = done[l];
      if (done[l]) begin
        cal_result[l] = CAL_DONE;
        cal_scan_age[l][o] = frame_age(bcid[l]);
        cfg_bofs[l] = cal_scan_age[l][o];
        lnk_cfg_apply(l);
      end
    end
    clear_flags(active);
    wait_xings(cal_observe);
    read_linkset(REG_LINK_FLAGGED, flagged);
    for (int l = 0; l < nl; l++) begin
      if (!active[l] || !flagged[l]) continue;
      read_sticky(l, flags);
      if (flags[STK_CRC] || flags[STK_BCID] || flags[STK_RX] || flags[STK_DOWN])
        cal_scan_ok[l][o] = 1'b0;
    end
  end
  cal_retries = keep_retries;

  // raw window: consecutive error-free offsets, one crossing older per step down
  for (int l = 0; l < nl; l++) begin
    if (!active[l]) continue;
    cal_age_old[l] = -1;
    if (!cal_scan_ok[l][cal_offset_min[l]] ||
        cal_scan_age[l][cal_offset_min[l]] != cal_age_min[l]) begin
      cal_result[l] = CAL_NO_WINDOW;
      continue;
    end
    cal_age_old[l] = cal_age_min[l];
    for (int step = 1; step < 8; step++) begin
      offset = pos_mod(cal_offset_min[l] - step, 8);
      if (!cal_scan_ok[l][offset] || cal_scan_age[l][offset] != pos_mod(cal_age_min[l] + step, reg_orbit)) break;
      cal_age_old[l] = pos_mod(cal_age_min[l] + step, reg_orbit);
    end
  end
endtask

// TARGET MODE: the offset whose age is the target, inside the usable window
task cal_target(input linkset_t links, input int age);
  for (int l = 0; l < nl; l++) begin
    if (!links[l] || cal_result[l] != CAL_DONE) continue;
    if (pos_mod(age - cal_age_min[l], reg_orbit) >= pos_mod(cal_age_old[l] - cal_age_min[l], reg_orbit)) begin
      cal_result[l] = CAL_TARGET_OUTSIDE;
      continue;
    end
    cfg_offset[l] = pos_mod(cal_offset_min[l] - pos_mod(age - cal_age_min[l], reg_orbit), 8);
    cfg_bofs[l] = age;
    lnk_cfg_apply(l);
  end
endtask

function void cal_report(linkset_t links);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    $display("cal: link %0d %s phase %0d UI: %s, c %0d, WR_DELAY %0d, RD_OFFSET %0d, age %0d, oldest %0d",
             l, link_kind(l), lk_phase[l], cal_result_name(cal_result[l]), cal_change[l],
             cfg_delay[l], cfg_offset[l], cal_age_min[l], cal_age_old[l]);
  end
endfunction

// Window position j of the arming end-of-frame word predicted by the arm window rule
// for a pulse at a strobe edge. Valid when no link edge coincides with the strobe edge.
function int predict_arm_position(int link, int delay);
  int eof_pos;
  eof_pos = (link < num_barrel) ? 3 : 5;
  return pos_mod(eof_pos + floor_div(lk_phase[link], UI_PER_WORD) - 2 - delay, 8);
endfunction

// Sender crossing of the frame read in crossing read_xing after a pulse in crossing pulse_xing.
function longint predict_read_bunch(int link, int delay, int offset, longint pulse_xing,
                                    longint read_xing);
  longint arm_edge;
  longint arm_bunch;
  longint slot_bunch;
  longint eof_fs;
  int eof_pos;
  int slot;
  eof_pos = (link < num_barrel) ? 3 : 5;
  arm_edge = 8 * pulse_xing + 2 + longint'(delay) + longint'(predict_arm_position(link, delay));
  arm_bunch = (arm_edge - longint'(eof_pos) - longint'(floor_div(lk_phase[link], UI_PER_WORD))) / 8;
  slot = pos_mod(offset + int'(read_xing - pulse_xing), 8);
  slot_bunch = arm_bunch + 1 + longint'(slot);
  // the latest frame of that slot written by the end of cycle 0 of the reading crossing
  forever begin
    eof_fs = (8 * (slot_bunch + 8) + longint'(eof_pos) + 1) * WORD_FS + longint'(lk_phase[link]) * UI_FS;
    if (eof_fs > read_xing * XING_FS + T_SYS_FS) break;
    slot_bunch += 8;
  end
  return slot_bunch;
endfunction

// ENGINE PREDICTIONS
// Results of the calibration engine as the Calibration section defines them, computed from the
// link phase and label alone. They hold when every BCID latch is at least eight crossings after
// its pulse, so that no slot of the previous pointer sequence is latched.
localparam int RES_NONE = 0;
localparam int RES_DONE = 1;
localparam int RES_NO_BORDER = 2;
localparam int RES_NO_WINDOW = 3;
localparam int RES_TARGET_OUTSIDE = 4;
localparam int RES_LINK_ERRORS = 5;
localparam int RES_TIMEOUT = 6;
localparam int RES_PENDING = 7;

int pre_result[MAX_LINKS][2];  // second index: E on the other edge of an open link
int pre_border[MAX_LINKS][2];
int pre_delay[MAX_LINKS][2];
int pre_offset_min[MAX_LINKS][2];
int pre_offset[MAX_LINKS][2];
int pre_offset_last[MAX_LINKS][2];  // RD_OFFSET of the last scan step
int pre_bofs[MAX_LINKS][2];
int pre_age_min[MAX_LINKS][2];
int pre_age_old[MAX_LINKS][2];
int pre_map[MAX_LINKS][2];
int pre_arm[MAX_LINKS][2][8];  // window position of the arming word per write-side step
int pre_bcid[MAX_LINKS][2][8];  // latched BCID per write-side step

function string res_name(int code);
  case (code)
    RES_NONE: return "NONE";
    RES_DONE: return "DONE";
    RES_NO_BORDER: return "NO_BORDER";
    RES_NO_WINDOW: return "NO_WINDOW";
    RES_TARGET_OUTSIDE: return "TARGET_OUTSIDE";
    RES_LINK_ERRORS: return "LINK_ERRORS";
    RES_TIMEOUT: return "TIMEOUT";
    default: return "PENDING";
  endcase
endfunction

function longint slot_write_fs(int link, longint bunch, int word);
  return (8 * bunch + longint'(word) + 1) * WORD_FS + longint'(lk_phase[link]) * UI_FS;
endfunction

// A link edge on the strobe edge may take the pulse there in simulation, and one less than the
// pulse path budget after it may take the pulse one edge later.
localparam longint PULSE_BUDGET_FS = 64'd300_000;

function bit pulse_edge_open(int link);
  return longint'(pos_mod(lk_phase[link], UI_PER_WORD)) * UI_FS < PULSE_BUDGET_FS;
endfunction

// Frame age in crossings (reading crossing less sender crossing) of the slot read in cycle 0,
// long after a pulse at a strobe edge, and whether the next frame of that slot has started
// to overwrite it by the end of cycle 0. With other_edge set, an open link takes its other edge.
function int predict_slot_age(int link, int delay, int offset, bit other_edge, output bit overlap,
                              output int arm_position);
  int eof_pos;
  int whole;
  int part;
  longint first_edge;
  longint arm_bunch;
  longint frame;
  longint read_xing;
  longint read_fs;
  eof_pos = (link < num_barrel) ? 3 : 5;
  whole = floor_div(lk_phase[link], UI_PER_WORD);
  part = pos_mod(lk_phase[link], UI_PER_WORD);
  first_edge = ((part > 0) ? 0 : 1) + 2 + longint'(delay);
  if (other_edge && pulse_edge_open(link)) first_edge += (part > 0) ? 1 : -1;
  arm_bunch = longint'(floor_div(int'(first_edge) - eof_pos - whole + 7, 8));
  arm_position = 8 * int'(arm_bunch) + eof_pos + whole - int'(first_edge);
  read_xing = 16;
  read_fs = read_xing * XING_FS + T_SYS_FS;
  frame = arm_bunch + 1 + longint'(pos_mod(offset + int'(read_xing), 8));
  while (slot_write_fs(link, frame + 8, eof_pos) <= read_fs) frame += 8;
  while (slot_write_fs(link, frame, eof_pos) > read_fs) frame -= 8;
  overlap = slot_write_fs(link, frame + 8, 0) <= read_fs;
  return int'(read_xing - frame);
endfunction

function int latch_age(int link, int frames);
  return pos_mod(reg_bc_load + frames + lk_label[link], reg_orbit);
endfunction

// Frame age at the minimum-latency offset, for choosing labels before a run.
function int predict_min_frames(int link, bit early);
  int frames[8];
  int border;
  int delay;
  int position;
  bit overlap;
  for (int d = 0; d < 8; d++) frames[d] = predict_slot_age(link, d, 4, early, overlap, position);
  border = 0;
  for (int d = 1; d < 8; d++) begin
    if (frames[d] != frames[0]) begin
      border = d;
      break;
    end
  end
  delay = (border + 4) % 8;
  return predict_slot_age(link, delay, (delay == 0) ? 6 : 5, early, overlap, position);
endfunction

function void predict_engine(int link, int mode, int target);
  int frames[8];
  int frames_min;
  int age_k;
  int offset;
  int position;
  int last;
  bit overlap;
  bit one_border;
  for (int e = 0; e < 2; e++) begin
    pre_result[link][e] = RES_DONE;
    pre_map[link][e] = 0;
    pre_age_min[link][e] = 0;
    pre_age_old[link][e] = 0;
    pre_border[link][e] = 0;
    pre_offset_last[link][e] = 4;

    // write side at RD_OFFSET 4
    for (int d = 0; d < 8; d++) begin
      frames[d] = predict_slot_age(link, d, 4, e != 0, overlap, position);
      pre_arm[link][e][d] = position;
      pre_bcid[link][e][d] = pos_mod(-frames[d] - lk_label[link], reg_orbit);
      if (overlap) pre_result[link][e] = RES_LINK_ERRORS;
    end
    for (int d = 1; d < 8; d++) begin
      if (frames[d] != frames[0]) begin
        pre_border[link][e] = d;
        break;
      end
    end
    one_border = 1'b1;
    for (int d = 1; d < 8; d++) begin
      if (d < pre_border[link][e] || pre_border[link][e] == 0) one_border &= frames[d] == frames[0];
      else one_border &= frames[d] == frames[0] - 1;
    end
    if (pre_result[link][e] == RES_DONE && !one_border) pre_result[link][e] = RES_NO_BORDER;
    pre_delay[link][e] = (pre_border[link][e] + 4) % 8;
    if (pre_result[link][e] != RES_DONE) begin
      pre_delay[link][e] = 7;
      continue;
    end

    // read-side scan from the minimum-latency offset towards older frames
    pre_offset_min[link][e] = (pre_delay[link][e] == 0) ? 6 : 5;
    frames_min = predict_slot_age(link, pre_delay[link][e], pre_offset_min[link][e], e != 0, overlap,
                                  position);
    pre_age_min[link][e] = latch_age(link, frames_min);
    last = -1;
    for (int k = 0; k < 8; k++) begin
      offset = pos_mod(pre_offset_min[link][e] - k, 8);
      pre_offset_last[link][e] = offset;
      age_k = predict_slot_age(link, pre_delay[link][e], offset, e != 0, overlap, position);
      if (overlap || age_k != frames_min + k) break;
      pre_map[link][e] |= 1 << offset;
      last = k;
    end
    if (last < 0) begin
      pre_result[link][e] = RES_NO_WINDOW;
      continue;
    end
    pre_age_old[link][e] = pos_mod(pre_age_min[link][e] + last, reg_orbit);

    if (mode == 0) begin
      pre_offset[link][e] = pre_offset_min[link][e];
      pre_bofs[link][e] = pre_age_min[link][e];
    end else if (pos_mod(target - pre_age_min[link][e], reg_orbit) < last) begin
      pre_offset[link][e] = pos_mod(pre_offset_min[link][e] - pos_mod(target - pre_age_min[link][e], reg_orbit), 8);
      pre_bofs[link][e] = target;
    end else begin
      pre_result[link][e] = RES_TARGET_OUTSIDE;
    end
  end
endfunction
