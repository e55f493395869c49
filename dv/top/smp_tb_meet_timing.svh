// REQUESTS THAT MEET ON THE TIMING UNIT, FRAME LOCK AND RESET RELEASE

// TX FRAMES OF THE RUN
// An entry is taken at the clk_sys edge after smp_tb_txmon has logged the frame.
longint timing_tx_sof[$];
int timing_tx_bcid[$];
logic [127:0] timing_tx_map[$];

task timing_tx_monitor();
  int count;
  count = tx_frames;
  forever begin
    @(posedge vif.clk_sys);
    if (tx_frames == count) continue;
    count = tx_frames;
    timing_tx_sof.push_back(tx_last_edge);
    timing_tx_bcid.push_back(tx_last_bcid);
    timing_tx_map.push_back(tx_last_map);
  end
endtask

// First clk_sys edge at or after a time.
function longint edge_at(longint t_fs);
  longint index;
  index = t_fs * CYC / XING_FS;
  while (index > 0 && sys_edge_fs(index - 1) >= t_fs) index--;
  while (sys_edge_fs(index) < t_fs) index++;
  return index;
endfunction

// First crossing at or after a crossing that ends an orbit of the testbench TTC.
function longint orbit_end_from(longint crossing);
  return (crossing + longint'(orbit_len)) / longint'(orbit_len) * longint'(orbit_len) - 1;
endfunction

// A transfer is applied or sampled at the target edge, which starts its
// completing cycle, so its setup phase starts two edges before.
task apb_placed(input longint target, input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr);
  while (sys_edge < target - 2) @(posedge vif.clk_sys);
  if (sys_edge != target - 2 || now_fs() != sys_edge_fs(sys_edge))
    tb_error($sformatf("transfer to %04h for edge %0d starts late, at edge %0d", addr, target, sys_edge));
  apb_xfer(write, addr, wdata, 4'hF, rdata, slverr);
  if (slverr) tb_error($sformatf("transfer to %04h at edge %0d has PSLVERR", addr, target));
endtask

// Time at which the input register of a link samples a word of a bunch.
function longint word_sample_fs(int link, longint bunch, int word);
  return (8 * bunch + longint'(word)) * WORD_FS + longint'(lk_phase[link]) * UI_FS;
endfunction

function int eof_position(int link);
  return (link < num_barrel) ? 3 : 5;
endfunction

// BC_LOAD WRITES AROUND A LATER BCR
int bcload_age[MAX_LINKS];  // crossings from the sender to the reading crossing
longint bcload_from[$];  // bunch counter is crossing + value modulo the orbit from this crossing on
int bcload_value[$];

function int bcload_bc(longint crossing);
  int value;
  value = 0;
  foreach (bcload_from[i]) if (bcload_from[i] <= crossing) value = bcload_value[i];
  return pos_mod(int'(crossing % longint'(orbit_len)) + value, orbit_len);
endfunction

// Moves the BCID of every link by delta from the frame that a crossing reads, so
// that the links follow the bunch counter. A link builds a frame at its word 0,
// and its label is changed half a crossing before that.
task bcload_relabel(input longint crossing, input int delta);
  longint due[MAX_LINKS];
  bit done[MAX_LINKS];
  int next;
  for (int l = 0; l < nl; l++) begin
    due[l] = word_sample_fs(l, crossing - longint'(bcload_age[l]), 0) - 5 * WORD_FS;
    done[l] = 1'b0;
    if (due[l] <= now_fs()) tb_error($sformatf("link %0d relabelled late for crossing %0d", l, crossing));
  end
  for (int n = 0; n < nl; n++) begin
    next = -1;
    for (int l = 0; l < nl; l++) if (!done[l] && (next < 0 || due[l] < due[next])) next = l;
    wait_until_fs(due[next]);
    lk_label[next] = pos_mod(lk_label[next] - delta, orbit_len);
    done[next] = 1'b1;
  end
endtask

// One write of BC_LOAD completing in a cycle of the crossing of a later BCR, or
// with at_edge set in cycle 0 of the next crossing, so that it is applied at
// the strobe edge that loads the BCR. A load moves the count forward by 1 to
// ORBIT_LEN - 9, because a move back by up to eight would make the link model
// repeat a BCID within the eight crossings in which the checker looks a frame
// up by its BCID.
task bcload_case(input int cycle, input bit at_edge, input int bcr_cycle);
  longint bcr;
  longint load;
  longint write_crossing;
  int value;
  int delta;
  bit flag_first;
  logic [31:0] data;
  logic [31:0] sticky;
  bit slverr;
  bcr = orbit_end_from(sys_edge / CYC + 6);
  value = pos_mod(reg_bc_load + 1 + tb_rand(orbit_len - 9), orbit_len);
  delta = value - reg_bc_load;
  load = at_edge ? bcr + longint'(orbit_len) + 1 : bcr + 1;
  write_crossing = at_edge ? bcr + 1 : bcr;
  log_point($sformatf("BC_LOAD %0d to %0d completing in cycle %0d of crossing %0d, BCR in cycle %0d of %0d",
                      reg_bc_load, value, cycle, write_crossing, bcr_cycle, bcr));
  fork
    bcload_relabel(load, delta);
  join_none
  apb_placed(write_crossing * CYC + longint'(cycle), 1'b1, REG_BC_LOAD, 32'(value), data, slverr);
  reg_bc_load = value;
  bcload_from.push_back(load);
  bcload_value.push_back(value);

  // The BCR is checked against the value held in its own cycle.
  flag_first = !at_edge && cycle <= bcr_cycle;
  while (sys_edge < (bcr + 1) * CYC + 3) @(posedge vif.clk_sys);
  reg_read(REG_STICKY, sticky);
  if (sticky[1] != flag_first || sticky[0])
    tb_error($sformatf("BC_LOAD written in cycle %0d%s: STICKY %0b after the BCR, expected BCR_ORBIT %0d",
                       cycle, at_edge ? " of the loading edge" : "", sticky[1:0], flag_first));
  if (at_edge) begin
    while (sys_edge < load * CYC + 3) @(posedge vif.clk_sys);
    reg_read(REG_STICKY, sticky);
    if (sticky[1:0] != 2'b10)
      tb_error($sformatf("BC_LOAD applied at the loading edge: STICKY %0b after the next BCR, expected 10",
                         sticky[1:0]));
  end
  reg_read(REG_TIM_STATUS, data);
  if (int'(data[27:16]) != bcload_bc(load))
    tb_error($sformatf("bunch counter %0d in crossing %0d, expected %0d", data[27:16], load, bcload_bc(load)));
  if (sticky[1:0] != 0) reg_write(REG_STICKY, 32'h3);
endtask

// The BCRs come in cycle bcr_cycle, so a write completing in a later cycle of
// that crossing lies between a BCR and the strobe edge that loads it.
task test_meet_bcload(input int bcr_cycle);
  int age;
  int checked;
  int near_load;
  int want;
  longint first;
  longint crossing;
  linkset_t flagged;
  logic [31:0] data;
  fork
    timing_tx_monitor();
  join_none

  random_phases(1'b1);
  bring_up(32, 0, 10 - bcr_cycle, 0, 1'b1);
  align_min_latency(age);
  for (int l = 0; l < nl; l++) bcload_age[l] = pos_mod(cfg_bofs[l] - lk_label[l] - reg_bc_load, orbit_len);
  log_check(1'b1);
  wait_xings(4);
  first = sys_edge / CYC + 1;

  for (int pass = 0; pass < 2; pass++) begin
    for (int k = 0; k < 12; k++) begin
      if (pass == 0) bcload_case((k < 11) ? k : 0, k == 11, bcr_cycle);
      else bcload_case((k < 11) ? 10 - k : 0, k == 11, bcr_cycle);
    end
  end
  wait_xings(4);
  log_check(1'b0);
  wait_xings(3);

  // frame BCID of every crossing against the loads
  checked = 0;
  near_load = 0;
  foreach (timing_tx_sof[i]) begin
    crossing = (timing_tx_sof[i] - tx_start) / CYC;
    if (crossing < first) continue;
    want = pos_mod(bcload_bc(crossing) - age, orbit_len);
    checked++;
    foreach (bcload_from[j]) if (crossing >= bcload_from[j] - 1 && crossing <= bcload_from[j]) near_load++;
    if (timing_tx_bcid[i] != want)
      tb_error($sformatf("crossing %0d: frame BCID %0d, expected %0d", crossing, timing_tx_bcid[i], want));
    if (timing_tx_map[i] != {{(128 - MAX_LINKS) {1'b0}}, all_links()})
      tb_error($sformatf("crossing %0d: used-link map %032h, every link expected", crossing, timing_tx_map[i]));
  end
  $display("map: BC_LOAD %0d writes, %0d TX frames checked, %0d of them in the crossing before or at a load",
           bcload_from.size(), checked, near_load);
  if (near_load < 2 * bcload_from.size()) tb_error("frames around the loads missing");
  read_linkset(REG_LINK_FLAGGED, flagged);
  reg_read(REG_STICKY, data);
  if (flagged != 0 || data[1:0] != 0)
    tb_error($sformatf("flags after the BC_LOAD writes: links %0h, STICKY %0b", flagged, data[1:0]));
endtask

// LOCK_LOSS WRITES WHILE A LINK COUNTS BAD FRAME PERIODS
// The specification bounds neither the link cycles that a LOCK_LOSS write takes
// to reach a link ("a few") nor the link cycle that judges a period. The test
// takes at most three word periods from the edge that applies the write, and
// the two word periods after the input register samples the end-of-frame
// position. A write whose reach overlaps a judgement may have that period
// compared with the old value, the new one or a mix of their bits.
localparam longint LOCK_REACH_FS = 3 * WORD_FS;
localparam longint LOCK_JUDGE_FS = 2 * WORD_FS;
localparam longint LOCK_POLL_FS = 4 * WORD_FS + HALF_WORD_FS;
localparam int LOCK_MAX_PERIODS = 20;

int lock_episodes;
int lock_strict;
int lock_overlap;

task lock_idle(input int link, input longint from_fs, input longint to_fs);
  wait_until_fs(from_fs);
  lk_idle[link] = 1'b1;
  wait_until_fs(to_fs);
  lk_idle[link] = 1'b0;
endtask

// A link is sent idle periods from a bunch on, and LOCK_LOSS is written after
// some of them have been judged. Write k is applied at the first edge at least
// offset_fs after the sample of the end-of-frame position of bad period
// after[k], plus extra[k] cycles. With idle 0 the line stays idle for one
// period past the latest loss that the rule allows.
task lock_episode(input string name, input int link, input int old_value, input int writes,
                  input int after[2], input longint offset_fs[2], input int extra[2], input int value[2],
                  input int idle);
  longint first;  // first bad bunch
  longint judge[LOCK_MAX_PERIODS + 4];
  longint apply[2];
  longint poll[LOCK_MAX_PERIODS + 4];
  longint lowest;
  longint highest;
  bit may_lose[LOCK_MAX_PERIODS + 4];
  bit may_keep;
  bit lock_seen[LOCK_MAX_PERIODS + 4];
  int values[3];
  int settled;
  int overlap;
  int low;
  int high;
  int sent;
  int polls;
  int lost;
  int next;
  int code;
  int frame;
  bit ok;
  bit any_overlap;
  bit slverr;
  string allowed;
  logic [31:0] data;
  linkset_t flagged;
  int eof;

  reg_write(REG_LINK_CFG, 32'(old_value));
  clear_counts(single(link));
  reg_write(lnk_addr(link, LNK_STICKY), 32'hF);
  log_dc(link, 1'b1);
  log_point($sformatf("LOCK_LOSS %0d link %0d: %s", old_value, link, name));
  eof = eof_position(link);
  first = sys_edge / CYC + 3;
  for (int j = 0; j <= LOCK_MAX_PERIODS + 3; j++) judge[j] = word_sample_fs(link, first + longint'(j) - 1, eof);
  values[0] = old_value;
  for (int k = 0; k < writes; k++) begin
    apply[k] = edge_at(judge[after[k]] + offset_fs[k]) + longint'(extra[k]);
    values[k+1] = value[k];
  end

  // periods at which the rule lets the link lose lock
  sent = (idle > 0) ? idle : 0;
  may_keep = 1'b1;
  any_overlap = 1'b0;
  for (int j = 0; j <= LOCK_MAX_PERIODS + 3; j++) may_lose[j] = 1'b0;
  for (int j = 1; j <= LOCK_MAX_PERIODS && may_keep && (idle == 0 || j <= idle); j++) begin
    settled = 0;
    overlap = 0;
    for (int k = 0; k < writes; k++) begin
      if (sys_edge_fs(apply[k]) + LOCK_REACH_FS < judge[j]) settled++;
      else if (sys_edge_fs(apply[k]) <= judge[j] + LOCK_JUDGE_FS) overlap++;
    end
    low = values[settled];
    high = values[settled];
    for (int k = settled; k < settled + overlap; k++) begin
      if ((values[k] & values[k+1]) < low) low = values[k] & values[k+1];
      if ((values[k] | values[k+1]) > high) high = values[k] | values[k+1];
    end
    if (overlap > 0) any_overlap = 1'b1;
    may_lose[j] = j >= low;
    may_keep = j < high;
    if (!may_keep && idle == 0) sent = j + 1;
  end
  if (sent == 0) tb_error($sformatf("%s: no loss within %0d periods", name, LOCK_MAX_PERIODS));
  if (any_overlap) lock_overlap++;
  else lock_strict++;
  allowed = "";
  for (int j = 1; j <= sent; j++) if (may_lose[j]) allowed = {allowed, $sformatf(" %0d", j)};
  if (may_keep) allowed = {allowed, " none"};

  // LNK_STATUS after each judgement, moved off the writes
  polls = sent + 2;
  for (int j = 0; j < polls; j++) begin
    lowest = edge_at(judge[j] + LOCK_JUDGE_FS + 3 * T_SYS_FS);
    highest = edge_at(judge[j+1] + WORD_FS) - 1;
    poll[j] = edge_at(judge[j] + LOCK_POLL_FS);
    for (int k = 0; k < writes; k++) begin
      if (poll[j] > apply[k] - 3 && poll[j] < apply[k] + 3) begin
        if (apply[k] + 3 <= highest && (k + 1 >= writes || apply[k+1] >= apply[k] + 6)) poll[j] = apply[k] + 3;
        else poll[j] = apply[k] - 3;
      end
    end
    for (int k = 0; k < writes; k++) if (poll[j] > apply[k] - 3 && poll[j] < apply[k] + 3) poll[j] = -1;
    if (poll[j] < lowest || poll[j] > highest || (j > 0 && poll[j] < poll[j-1] + 3))
      tb_error($sformatf("%s: status read after period %0d cannot be placed", name, j));
  end

  fork
    lock_idle(link, word_sample_fs(link, first - 1, eof) - HALF_WORD_FS,
              word_sample_fs(link, first + longint'(sent) - 1, eof) - HALF_WORD_FS);
  join_none

  next = 0;
  for (int j = 0; j < polls; j++) begin
    while (next < writes && apply[next] < poll[j]) begin
      apb_placed(apply[next], 1'b1, REG_LINK_CFG, 32'(value[next]), data, slverr);
      next++;
    end
    apb_placed(poll[j], 1'b0, lnk_addr(link, LNK_STATUS), 32'h0, data, slverr);
    lock_seen[j] = data[ST_LOCK];
  end
  while (next < writes) begin
    apb_placed(apply[next], 1'b1, REG_LINK_CFG, 32'(value[next]), data, slverr);
    next++;
  end

  // first period after which LOCK read 0, and no relock while the line is idle
  lost = 0;
  for (int j = 0; j < polls; j++) begin
    if (lost == 0 && !lock_seen[j]) lost = (j == 0) ? -1 : j;
    else if (lost != 0 && lock_seen[j] && j <= sent)
      tb_error($sformatf("%s: link %0d locked again after period %0d on an idle line", name, link, j));
  end
  $display("map: lockloss %s, link %0d, LOCK_LOSS %0d to %0d%s, allowed:%s, lost after %s", name, link, old_value,
           value[0], (writes > 1) ? $sformatf(" to %0d", value[1]) : "", allowed,
           (lost > 0) ? $sformatf("%0d", lost) : "none");
  lock_episodes++;
  if (lost < 0) tb_error($sformatf("%s: link %0d not locked before its bad periods", name, link));
  else if (lost == 0 && !may_keep) tb_error($sformatf("%s: link %0d kept lock, allowed:%s", name, link, allowed));
  else if (lost > 0 && !may_lose[lost])
    tb_error($sformatf("%s: link %0d lost lock after period %0d, allowed:%s", name, link, lost, allowed));

  // counters and flags once the link is up again
  wait_until_fs(word_sample_fs(link, first + longint'(sent), eof));
  wait_up(single(link), 40, ok);
  if (!ok) tb_error($sformatf("%s: link %0d not up again", name, link));
  wait_xings(2);
  read_counts(link, code, frame);
  if (code != 0 || frame != ((lost > 0) ? lost : sent))
    tb_error($sformatf("%s: link %0d counts %0d code and %0d frame errors, expected 0 and %0d", name, link, code,
                       frame, (lost > 0) ? lost : sent));
  if (lost > 0) expect_flags(link, 4'b1000, 4'b1010, name);
  else expect_flags(link, 4'b0100, 4'b1110, name);
  read_linkset(REG_LINK_FLAGGED, flagged);
  flagged[link] = 1'b0;
  if (flagged != 0) tb_error($sformatf("%s: other links flagged %0h", name, flagged));
  log_dc(link, 1'b0);
  clear_flags(single(link));
  wait_xings(2);
endtask

task test_meet_lockloss();
  int age;
  int link;
  int after[2];
  longint offset[2];
  int extra[2];
  int value[2];
  random_phases(1'b1);
  bring_up(32, 0, tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  clear_counts(all_links());
  clear_flags(all_links());
  log_check(1'b1);
  wait_xings(4);

  // writes in the middle between two judgements
  offset = '{7 * HALF_WORD_FS, 7 * HALF_WORD_FS};
  extra = '{0, 0};
  after = '{5, 0};
  value = '{3, 0};
  lock_episode("lowered below the count", 1, 9, 1, after, offset, extra, value, 0);
  lock_episode("lowered below the count, line good again", num_barrel + 1, 9, 1, after, offset, extra, value, 5);
  after = '{4, 0};
  value = '{4, 0};
  lock_episode("lowered to the count", 2, 9, 1, after, offset, extra, value, 0);
  after = '{3, 0};
  value = '{6, 0};
  lock_episode("lowered above the count", num_barrel + 2, 10, 1, after, offset, extra, value, 0);
  after = '{2, 0};
  value = '{8, 0};
  lock_episode("raised while counting", 3, 4, 1, after, offset, extra, value, 0);
  after = '{2, 4};
  value = '{5, 10};
  lock_episode("lowered and raised again", num_barrel + 3, 10, 2, after, offset, extra, value, 0);
  after = '{2, 3};
  value = '{4, 12};
  lock_episode("lowered to the next period and raised before it", 4, 12, 2, after, offset, extra, value, 0);

  // a write completing in each cycle of a crossing, across the judgement of period 3
  after = '{2, 0};
  offset = '{9 * WORD_FS / 4, 0};
  for (int k = 0; k < 11; k++) begin
    extra = '{k, 0};
    link = (k % 2 == 0) ? k / 2 % num_barrel : num_barrel + (k / 2) % num_endcap;
    value = '{3, 0};
    lock_episode($sformatf("lowered, edge %0d of the sweep", k), link, 8, 1, after, offset, extra, value, 0);
    link = (k % 2 == 0) ? num_barrel + (k + 4) % num_endcap : (k + 4) % num_barrel;
    value = '{8, 0};
    lock_episode($sformatf("raised, edge %0d of the sweep", k), link, 3, 1, after, offset, extra, value, 0);
  end
  reg_write(REG_LINK_CFG, 32'd4);
  wait_xings(4);
  log_check(1'b0);
  $display("map: lockloss %0d episodes, %0d with every judgement clear of the writes, %0d with a judgement inside a write's reach",
           lock_episodes, lock_strict, lock_overlap);
  if (lock_strict < 10 || lock_overlap < 4) tb_error("sweep does not reach both kinds of placement");
endtask

// RST_SYS_N RELEASED WITH LINK RESETS HELD, BCR IN THE FIRST CYCLE AFTER IT
task test_meet_release();
  int age;
  int held[2];
  int saved_bofs[MAX_LINKS];
  int saved_delay[MAX_LINKS];
  int saved_offset[MAX_LINKS];
  int saved_orbit;
  int count;
  int errors;
  longint bcr;
  longint release_crossing;
  longint crossing;
  longint pulse_crossing;
  longint first_used;
  longint out_until[2];
  longint up_from[2];
  longint locked_crossing;
  logic [31:0] data;
  logic [31:0] status;
  linkset_t others;
  bit ok;
  bit want;
  fork
    timing_tx_monitor();
  join_none

  random_phases(1'b1);
  bring_up(32, 0, 0, 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  wait_xings(6);

  // a barrel link without auto-realign and an endcap link with it
  held = '{2, num_barrel + 5};
  others = all_links();
  log_point("link resets held");
  foreach (held[i]) begin
    others[held[i]] = 1'b0;
    log_dc(held[i], 1'b1);
    lk_hold_reset[held[i]] = 1'b1;
  end
  wait_xings(4);
  foreach (held[i]) begin
    read_status(held[i], status);
    if (!status[ST_RESET] || status[ST_UP]) tb_error($sformatf("link %0d in reset reads status %03h", held[i], status[8:0]));
  end

  // The release is placed so that the TTC BCR, in cycle 10 of the last
  // crossing of an orbit, falls into the first cycle after it.
  for (int l = 0; l < nl; l++) begin
    saved_bofs[l] = cfg_bofs[l];
    saved_delay[l] = cfg_delay[l];
    saved_offset[l] = cfg_offset[l];
  end
  saved_orbit = reg_orbit;
  bcr = orbit_end_from(sys_edge / CYC + 8);
  while (sys_edge < (bcr - 4) * CYC) @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 2);
  log_point("system reset, BCR in the first cycle after release");
  sys_reset_assert();
  while (sys_edge < bcr * CYC + 7) @(posedge vif.clk_sys);
  sys_reset_release();
  if (sys_edge != bcr * CYC + 10) tb_error($sformatf("first cycle after the release starts at edge %0d", sys_edge));

  // frames of the first crossings, no link used and BCID counting from BC_LOAD 0
  while (sys_edge < (bcr + 1) * CYC + 3) @(posedge vif.clk_sys);
  reg_read(REG_TIM_STATUS, data);
  if (!data[0] || data[27:16] != 0)
    tb_error($sformatf("TIM_STATUS %08h in the first crossing after the BCR", data));
  while (sys_edge < (bcr + 4) * CYC + 1) @(posedge vif.clk_sys);
  log_check(1'b0);
  while (sys_edge < (bcr + 4) * CYC + tx_start + 12) @(posedge vif.clk_sys);
  count = 0;
  foreach (timing_tx_sof[i]) begin
    if (timing_tx_sof[i] <= bcr * CYC) continue;
    crossing = bcr + 1 + longint'(count);
    if (count < 4 && (timing_tx_sof[i] != crossing * CYC + tx_start || timing_tx_bcid[i] != count ||
                      timing_tx_map[i] != 0))
      tb_error($sformatf("frame %0d after the release at edge %0d: BCID %0d, map %032h, expected edge %0d, BCID %0d, no link",
                         count, timing_tx_sof[i], timing_tx_bcid[i], timing_tx_map[i], crossing * CYC + tx_start,
                         count));
    count++;
  end
  if (count < 4) tb_error($sformatf("%0d TX frames in the first four crossings after the BCR", count));
  reg_read(REG_STICKY, data);
  if (data[1:0] != 0) tb_error($sformatf("STICKY %0b after the first BCR", data[1:0]));

  // configuration again; the running links are realigned while the held links are in reset
  set_global(saved_orbit, 0, 0);
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++)
    reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  restore_isolation();
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = (l == held[1]);
    cfg_delay[l] = saved_delay[l];
    cfg_offset[l] = saved_offset[l];
    cfg_bofs[l] = saved_bofs[l];
    lnk_cfg_apply(l);
  end
  for (int l = 0; l < nl; l++) begin
    if (!others[l]) continue;
    cfg_auto[l] = 1'b1;
    lnk_cfg_apply(l);
  end
  set_trig_age(age);
  align_links(all_links());
  wait_up(others, 40, ok);
  if (!ok) tb_error("running links not up after the system reset");
  while (sys_edge < (bcr + longint'(orbit_len) + 1) * CYC + 3) @(posedge vif.clk_sys);
  reg_read(REG_STICKY, data);
  if (data[1:0] != 0) tb_error($sformatf("STICKY %0b after the BCR one orbit after the release", data[1:0]));
  wait_xings(2);
  clear_flags(all_links());
  log_check(1'b1);
  for (int x = 0; x < 3; x++) begin
    foreach (held[i]) begin
      read_status(held[i], status);
      if (!status[ST_RESET] || status[ST_UP])
        tb_error($sformatf("link %0d in reset reads status %03h after a pulse", held[i], status[8:0]));
    end
    wait_xings(1);
  end

  // link resets released; the link without auto-realign waits for its pulse
  log_point("link resets released");
  release_crossing = sys_edge / CYC;
  foreach (held[i]) lk_hold_reset[held[i]] = 1'b0;
  locked_crossing = -1;
  up_from[1] = -1;
  out_until[1] = release_crossing;
  // A status read samples the cycle that starts two edges before it returns.
  for (int x = 0; x < 16; x++) begin
    wait_cycle(2);
    read_status(held[0], status);
    if (status[ST_UP]) tb_error($sformatf("link %0d up without a pulse after its reset, status %03h", held[0], status[8:0]));
    if (locked_crossing < 0 && !status[ST_RESET] && status[ST_LOCK]) locked_crossing = sys_edge / CYC;
    read_status(held[1], status);
    if (status[ST_UP] && (status[ST_RESET] || !status[ST_LOCK]))
      tb_error($sformatf("link %0d up in reset or unlocked, status %03h", held[1], status[8:0]));
    if (up_from[1] < 0 && status[ST_UP]) up_from[1] = (sys_edge - 2) / CYC + 1;
    if (up_from[1] < 0) out_until[1] = (sys_edge - 2) / CYC;
  end
  if (locked_crossing < 0) tb_error($sformatf("link %0d not locked after its reset", held[0]));
  if (up_from[1] < 0) tb_error($sformatf("link %0d not up by auto-realign after its reset", held[1]));
  log_point("pulse of the link without auto-realign");
  align_links(single(held[0]));
  pulse_crossing = last_pulse_strobe / CYC;
  first_used = pulse_crossing + 3 + longint'(pos_mod(6 - cfg_offset[held[0]], 8));
  out_until[0] = first_used - 1;
  up_from[0] = first_used;
  wait_up(single(held[0]), 20, ok);
  if (!ok) tb_error($sformatf("link %0d not up after its pulse", held[0]));
  while (sys_edge / CYC < first_used + 2) @(posedge vif.clk_sys);
  foreach (held[i]) log_dc(held[i], 1'b0);
  run_checked(20);

  // used-link bits of the held links in every frame after the release
  errors = 0;
  count = 0;
  foreach (timing_tx_sof[i]) begin
    if (timing_tx_sof[i] <= bcr * CYC) continue;
    crossing = (timing_tx_sof[i] - tx_start) / CYC;
    count++;
    foreach (held[h]) begin
      if (crossing > out_until[h] && crossing < up_from[h]) continue;
      want = crossing >= up_from[h];
      if (timing_tx_map[i][held[h]] != want) begin
        errors++;
        if (errors <= 5)
          tb_error($sformatf("crossing %0d: link %0d %s, expected %s", crossing, held[h],
                             timing_tx_map[i][held[h]] ? "used" : "not used", want ? "used" : "not used"));
      end
    end
  end
  $display("map: release %0d TX frames after the release, link %0d out to crossing %0d and used from %0d (pulse %0d), link %0d out to %0d and used from %0d",
           count, held[0], out_until[0], up_from[0], pulse_crossing, held[1], out_until[1], up_from[1]);
  if (errors > 0) tb_error($sformatf("%0d used-link bits of the held links wrong", errors));
endtask
