// SNAPSHOT AND PLAYBACK REGISTERS
localparam logic [15:0] REG_SPY_CFG = 16'h7000;
localparam logic [15:0] REG_SPY_BCID = 16'h7004;
localparam logic [15:0] REG_SPY_LEN = 16'h7008;
localparam logic [15:0] REG_SPY_CMD = 16'h700C;
localparam logic [15:0] REG_SPY_STATUS = 16'h7010;
localparam logic [15:0] REG_SPY_STICKY = 16'h7014;
localparam logic [15:0] SPY_MEM_BASE = 16'h8000;
localparam int SPY_DEPTH = 32;
localparam int SPY_CMD_ARM = 1;
localparam int SPY_CMD_TRIG = 2;
localparam int SPY_CMD_PLAY = 4;
localparam int SPY_CMD_STOP = 8;
localparam int SPY_IDLE = 0;
localparam int SPY_RECORDING = 1;
localparam int SPY_WAITING = 2;
localparam int SPY_PLAYING = 3;
localparam int SPY_IRQ_DONE = 15;

// PATTERN AS WRITTEN
bit ok_flag;
bit spy_irq_unmasked;  // IRQ_MASK holds the DONE bit alone
logic [63:0] spy_pattern[SPY_DEPTH][8];
logic [7:0] spy_valid[SPY_DEPTH];

function int spy_groups();
  return nl / 8;
endfunction

function logic [15:0] spy_word_addr(int entry, int link, bit high);
  return SPY_MEM_BASE + 16'(128 * entry + 8 * link + (high ? 4 : 0));
endfunction

function logic [15:0] spy_flags_addr(int entry);
  return SPY_MEM_BASE + 16'(128 * entry + 'h40);
endfunction

function int spy_cfg(int group, bit trig_bcid, bit trig_err, bit start_bcid, bit loop, int post);
  return (post << 16) | (int'(loop) << 13) | (int'(start_bcid) << 12) | (int'(trig_err) << 9) |
      (int'(trig_bcid) << 8) | group;
endfunction

// Commands are applied in the middle of a crossing, clear of the cycle-0 edge that decides which
// crossing sees them.
task spy_cmd(input int value);
  wait_cycle(4);
  reg_write(REG_SPY_CMD, 32'(value));
endtask

// A command whose first access cycle is the given cycle of the crossing after next.
task spy_cmd_in_cycle(input int value, input int cycle);
  longint first;
  first = l1_xing_edge(l1_xing(sys_edge) + 2, cycle);
  rate_write_at(REG_SPY_CMD, 32'(value), first + 1);
endtask

task spy_status(output logic [31:0] status);
  reg_read(REG_SPY_STATUS, status);
endtask

task spy_wait_idle(input int xings, input string where);
  logic [31:0] status;
  for (int i = 0; i < xings; i++) begin
    spy_status(status);
    if (int'(status[1:0]) == SPY_IDLE) return;
    wait_xings(1);
  end
  tb_error($sformatf("%s: SPY_STATUS.STATE %0d after %0d crossings", where, status[1:0], xings));
endtask

task spy_expect_state(input int state, input string where);
  logic [31:0] status;
  spy_status(status);
  if (int'(status[1:0]) != state)
    tb_error($sformatf("%s: SPY_STATUS %08h, expected STATE %0d", where, status, state));
endtask

task spy_clear_done();
  reg_write(REG_SPY_STICKY, 32'h1);
endtask

// MEMORY WINDOW
task spy_write_word(input int entry, input int link, input logic [63:0] word);
  reg_write(spy_word_addr(entry, link, 1'b0), word[31:0]);
  reg_write(spy_word_addr(entry, link, 1'b1), word[63:32]);
endtask

task spy_read_entry(input int entry);
  logic [31:0] data;
  for (int i = 0; i < 8; i++) begin
    reg_read(spy_word_addr(entry, i, 1'b0), data);
    reg_read(spy_word_addr(entry, i, 1'b1), data);
  end
  reg_read(spy_flags_addr(entry), data);
endtask

// Reads back every entry that the last recording wrote, from its status, and at least the first
// min_entries.
task spy_read_snapshot(input string where, input bit triggered = 1'b1, input int min_entries = 0);
  logic [31:0] status;
  int entries;
  spy_status(status);
  if (triggered && !status[2]) tb_error($sformatf("%s: SPY_STATUS %08h without TRIGGERED", where, status));
  entries = status[3] ? SPY_DEPTH : int'(status[20:16]) + 1;
  if (entries < min_entries) entries = min_entries;
  for (int e = 0; e < entries; e++) spy_read_entry(e);
endtask

// Window accesses refused while a mode runs, and nothing changed: the mode goes on.
task spy_window_refused(input int entry, input string where);
  logic [31:0] data;
  bit slverr;
  apb_xfer(1'b0, spy_word_addr(entry, 3, 1'b0), 32'h0, 4'h0, data, slverr);
  if (!slverr || data != 0) tb_error($sformatf("%s: window read PSLVERR %0d data %08h", where, slverr, data));
  apb_xfer(1'b0, spy_flags_addr(entry), 32'h0, 4'h0, data, slverr);
  if (!slverr) tb_error($sformatf("%s: flags read not refused", where));
  reg_write_status(spy_word_addr(entry, 5, 1'b0), 32'hDEAD_BEEF, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: window write not refused", where));
  reg_write_status(spy_word_addr(entry, 5, 1'b1), 32'h0BAD_F00D, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: window commit not refused", where));
  reg_write_status(spy_flags_addr(entry), 32'hFF, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: flags write not refused", where));
  reg_write_status(REG_SPY_CFG, 32'h0, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: SPY_CFG write not refused", where));
  reg_write_status(REG_SPY_LEN, 32'h4, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: SPY_LEN write not refused", where));
  reg_write_status(REG_SPY_CMD, 32'(SPY_CMD_ARM), 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: ARM not refused", where));
  reg_write_status(REG_SPY_CMD, 32'(SPY_CMD_PLAY), 4'hF, slverr);
  if (!slverr) tb_error($sformatf("%s: PLAY not refused", where));
endtask

// PATTERNS
// Candidate words with RoIs 0 to 3, which the random overlap and isolation tables use, so that
// played candidates meet their neighbours often.
function logic [15:0] spy_cand(int entry, int link, int slot);
  longint unsigned h;
  int pt;
  h = hash3(64'(entry), 64'(link), 64'(slot) + 64'h5059);
  pt = (h % 10 < 7) ? 1 + int'((h >> 8) % 15) : 0;
  return {4'(h >> 32), 4'(pt), 8'((h >> 20) % 4)};
endfunction

task spy_write_pattern(input int group, input int len, input bit all_valid = 1'b0);
  logic [63:0] word;
  int link;
  for (int e = 0; e < len; e++) begin
    for (int i = 0; i < 8; i++) begin
      link = 8 * group + i;
      word = {spy_cand(e, link, 3), spy_cand(e, link, 2), spy_cand(e, link, 1), spy_cand(e, link, 0)};
      spy_pattern[e][i] = word;
      spy_write_word(e, i, word);
    end
    spy_valid[e] = all_valid ? 8'hFF : (e % 4 == 3) ? 8'h00 : 8'(hash3(64'(e), 64'(group), 64'h56) | 64'h1);
    reg_write(spy_flags_addr(e), 32'({20'(hash3(64'(e), 64'd0, 64'h46)), spy_valid[e]}));
  end
  reg_write(REG_SPY_LEN, 32'(len));
endtask

// Entry 0 places an equal-pT pair on a barrel-endcap boundary that crosses the group edge: slot 0
// of the played link at one RoI and slot 0 of the real link real_link at the other, both pt 9.
int spy_pair_boundary;
int spy_pair_value;

function int spy_barrel_of(int e);
  return (e / (num_endcap / 2)) * (num_barrel / 2) + ((e % (num_endcap / 2)) * (num_barrel / 2)) / (num_endcap / 2);
endfunction

task spy_equal_pair(input int group);
  int e;
  int played_link;
  int real_link;
  bit barrel;
  barrel = 8 * group < num_barrel;
  e = 0;
  if (barrel) while (spy_barrel_of(e) / 8 != group) e++;
  else e = 8 * group - num_barrel;
  played_link = barrel ? spy_barrel_of(e) : num_barrel + e;
  real_link = barrel ? num_barrel + e : spy_barrel_of(e);
  spy_pair_boundary = num_barrel + num_endcap + e;
  spy_pair_value = ovl_shadow[2*spy_pair_boundary];
  spy_table_write(OVL_BASE + 16'(8 * spy_pair_boundary), (1 << 16) | (11 << 8) | 10);
  force_cand(real_link, 0, 9, barrel ? 11 : 10);
  spy_pattern[0][played_link%8][15:0] = {8'h09, barrel ? 8'd10 : 8'd11};
  spy_write_word(0, played_link % 8, spy_pattern[0][played_link%8]);
  spy_valid[0][played_link%8] = 1'b1;
  reg_write(spy_flags_addr(0), {24'h0, spy_valid[0]});
  log_point($sformatf("spy equal pair link %0d and link %0d at boundary %0d", played_link, real_link, spy_pair_boundary));
endtask

task spy_equal_pair_end();
  release_forces();
  spy_table_write(OVL_BASE + 16'(8 * spy_pair_boundary), spy_pair_value);
endtask

// The model takes an overlap table write only between checked crossings, so the check pauses
// until the frames in flight have left.
task spy_table_write(input logic [15:0] addr, input int value);
  log_check(1'b0);
  wait_xings(3);
  reg_write(addr, 32'(value));
  ovl_shadow[(addr-OVL_BASE)/4] = value;
  wait_xings(1);
  log_check(1'b1);
endtask

// Plays once or in a loop from an orbit boundary or a programmed BCID.
task spy_play(input int group, input int len, input bit start_bcid, input int bcid, input bit loop,
              input int loop_xings);
  reg_write(REG_SPY_BCID, 32'(bcid));
  reg_write(REG_SPY_CFG, 32'(spy_cfg(group, 1'b0, 1'b0, start_bcid, loop, 0)));
  spy_cmd(SPY_CMD_PLAY);
  if (loop) begin
    wait_xings(loop_xings);
    spy_expect_state(SPY_PLAYING, "loop");
    spy_cmd(SPY_CMD_STOP);
  end
  spy_wait_idle(reg_orbit + len + 8, $sformatf("playback of group %0d", group));
  spy_clear_done();
endtask

// Arms a recording of one group, triggers it and reads it back.
localparam int SPY_SRC_CMD = 1;
localparam int SPY_SRC_BCID = 2;
localparam int SPY_SRC_BAD = 3;  // a link of the group sends one damaged frame
localparam int SPY_SRC_RESET = 4;  // a link of the group is held in reset

task spy_snapshot(input int group, input int source, input int post, input int lead);
  logic [31:0] status;
  int link;
  int bcid;
  link = 8 * group + 1 + tb_rand(7);
  bcid = 0;
  if (source == SPY_SRC_BCID) bcid = tb_rand(reg_orbit);
  reg_write(REG_SPY_BCID, 32'(bcid));
  reg_write(REG_SPY_CFG, 32'(spy_cfg(group, source == SPY_SRC_BCID, source >= SPY_SRC_BAD, 1'b0, 1'b0, post)));
  log_point($sformatf("spy snapshot group %0d source %0d post %0d", group, source, post));
  spy_cmd(SPY_CMD_ARM);
  wait_xings(lead);
  case (source)
    SPY_SRC_CMD: spy_cmd(SPY_CMD_TRIG);
    SPY_SRC_BAD: lk_kmis_fs[link] = now_fs();
    SPY_SRC_RESET: begin
      log_dc(link, 1'b1);
      lk_hold_reset[link] = 1'b1;
      wait_xings(4);
      lk_hold_reset[link] = 1'b0;
    end
    default: ;
  endcase
  spy_wait_idle(reg_orbit + post + 40, $sformatf("snapshot of group %0d", group));
  spy_status(status);
  reg_read(REG_SPY_STICKY, status);
  if (!status[0]) tb_error($sformatf("snapshot of group %0d: SPY_STICKY.DONE clear", group));
  if (spy_irq_unmasked && !vif.irq) tb_error("irq low with SPY_STICKY.DONE set and unmasked");
  spy_read_snapshot($sformatf("snapshot of group %0d", group));
  spy_clear_done();
  repeat (3) @(posedge vif.clk_sys);
  if (spy_irq_unmasked && vif.irq) tb_error("irq high after the W1C of SPY_STICKY.DONE");
  if (source == SPY_SRC_RESET) begin
    wait_up(single(link), 40, ok_flag);
    if (!ok_flag) tb_error($sformatf("link %0d not up again after its reset", link));
    wait_xings(4);
    log_dc(link, 1'b0);
  end
endtask

// TRIG with its first access cycle in cycle 0, 9 or 10 of a crossing. The model decides which
// crossing it triggers, and the status read after the end shows TRIG_ENTRY.
task spy_trig_cycles();
  logic [31:0] status;
  int cycles[3] = '{0, 9, 10};
  foreach (cycles[i]) begin
    log_point($sformatf("spy TRIG in cycle %0d", cycles[i]));
    reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b0, 1'b0, 2)));
    spy_cmd(SPY_CMD_ARM);
    wait_xings(2);
    spy_cmd_in_cycle(SPY_CMD_TRIG, cycles[i]);
    spy_wait_idle(8, $sformatf("TRIG in cycle %0d", cycles[i]));
    spy_status(status);
    spy_clear_done();
  end
endtask

// SNAPSHOT TESTS
task test_spy_snap();
  int age;
  int post;
  random_phases(1'b0);
  bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  clear_flags(all_links());
  reg_write(REG_IRQ_MASK, 32'(1 << SPY_IRQ_DONE));
  spy_irq_unmasked = 1'b1;
  log_check(1'b1);

  // every group once, each source, both ends of POST
  for (int g = 0; g < spy_groups(); g++) begin
    post = (g % 3 == 0) ? 0 : (g % 3 == 1) ? SPY_DEPTH - 1 : 1 + tb_rand(SPY_DEPTH - 2);
    spy_snapshot(g, 1 + g % 3, post, (g % 2 == 0) ? 2 : SPY_DEPTH + 3);
  end
  spy_snapshot(spy_groups() - 1, SPY_SRC_RESET, 3, 6);
  spy_snapshot(0, SPY_SRC_CMD, SPY_DEPTH - 1, SPY_DEPTH + 7);

  // STOP while recording, window refused, then re-arm
  reg_write(REG_SPY_CFG, 32'(spy_cfg(1, 1'b0, 1'b0, 1'b0, 1'b0, 4)));
  spy_cmd(SPY_CMD_ARM);
  wait_xings(3);
  spy_expect_state(SPY_RECORDING, "armed");
  spy_window_refused(7, "recording");
  spy_expect_state(SPY_RECORDING, "after refused accesses");
  spy_cmd(SPY_CMD_STOP);
  spy_wait_idle(4, "STOP");
  spy_read_snapshot("stopped recording", 1'b0, 8);
  spy_cmd(SPY_CMD_TRIG);
  spy_snapshot(1, SPY_SRC_CMD, 4, 5);
  spy_trig_cycles();
  log_check(1'b0);
  wait_xings(3);
endtask

// Single passes of two entries from a BCID, with a read in the cycle on each side of the edge at
// which STATE reads 3 and of the edge that ends the pass. The model checks every value.
task spy_play_edges();
  logic [31:0] data;
  longint start;
  longint pass_end;
  int bcid;
  spy_write_pattern(0, 2);
  for (int step = 0; step < 4; step++) begin
    log_point($sformatf("spy STATE and DONE at their edges, pass %0d", step));

    // start at least three crossings after the PLAY write
    reg_read(REG_TIM_STATUS, data);
    bcid = (int'(data[27:16]) + 6 + tb_rand(4)) % reg_orbit;
    reg_write(REG_SPY_BCID, 32'(bcid));
    reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b1, 1'b0, 0)));
    spy_cmd(SPY_CMD_PLAY);
    next_crossing_at_bc(bcid, longint'(CYC), start);
    pass_end = start + 3 * CYC;
    if (step < 3) reg_read_at(REG_SPY_STATUS, (step == 0) ? start : (step == 1) ? start + 1 : start - 1);
    reg_read_at((step % 2 == 0) ? REG_SPY_STATUS : REG_SPY_STICKY, (step < 2) ? pass_end - 1 : pass_end);
    spy_wait_idle(3, "pass of two entries");
    spy_clear_done();
  end
endtask

// PLAYBACK TESTS
task test_spy_play();
  int age;
  int group;
  int len;
  random_phases(1'b0);
  bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  cand_mode = MODE_ISO;
  log_check(1'b1);

  // a barrel group and an endcap group, each once from an orbit boundary and in a loop from a BCID
  for (int kind = 0; kind < 2; kind++) begin
    group = (kind == 0) ? num_barrel / 8 - 1 : num_barrel / 8 + tb_rand(num_endcap / 8);
    len = 4 + tb_rand(SPY_DEPTH - 4);
    spy_write_pattern(group, len);
    spy_equal_pair(group);
    for (int e = 0; e < len; e++) spy_read_entry(e);
    log_point($sformatf("spy play group %0d once", group));
    spy_play(group, len, 1'b0, 0, 1'b0, 0);
    log_point($sformatf("spy play group %0d loop", group));
    reg_write(REG_SPY_BCID, 32'(tb_rand(reg_orbit)));
    reg_write(REG_SPY_CFG, 32'(spy_cfg(group, 1'b0, 1'b0, 1'b1, 1'b1, 0)));
    spy_cmd(SPY_CMD_PLAY);
    spy_expect_state(SPY_WAITING, "waiting for the BCID");
    spy_window_refused(1, "waiting");
    wait_xings(reg_orbit + 2 * len + 3);
    spy_window_refused(2, "playing");
    spy_expect_state(SPY_PLAYING, "loop after refused accesses");
    spy_cmd(SPY_CMD_STOP);
    spy_wait_idle(3, "STOP of the loop");
    spy_equal_pair_end();
  end

  // one entry, played once from a BCID
  spy_write_pattern(0, 1);
  spy_play(0, 1, 1'b1, tb_rand(reg_orbit), 1'b0, 0);
  spy_play_edges();

  // STOP of a loop with its first access cycle in cycle 0, 9 or 10 of a played crossing
  spy_write_pattern(0, 6);
  for (int i = 0; i < 3; i++) begin
    log_point($sformatf("spy STOP in cycle %0d", (i == 0) ? 0 : 8 + i));
    reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b0, 1'b1, 0)));
    spy_cmd(SPY_CMD_PLAY);
    wait_xings(reg_orbit + 4);
    spy_cmd_in_cycle(SPY_CMD_STOP, (i == 0) ? 0 : 8 + i);
    spy_wait_idle(4, "STOP of a loop");
  end

  // Exchange with a neighbour model that marks some of its words PLAYED, while group 0, which
  // holds the lower edge link of boundary 0, is played.
  log_point("spy exchange with a played neighbour");
  log_check(1'b0);
  wait_xings(3);
  local_tables();
  nbr_tables();
  for (int l = 0; l < nl; l++) lk_edge[l] = is_edge_link(l);
  cand_mode = MODE_EDGE;
  nbr_kind[0] = NBR_GOOD;
  nbr_kind[1] = NBR_GOOD;
  nbr_played = 1'b1;
  fork
    nbr_run();
  join_none
  xch_set_cfg(3);
  wait_xings(3);
  xch_clear_errors();
  log_check(1'b1);
  spy_write_pattern(0, 6);
  spy_play(0, 6, 1'b0, 0, 1'b1, reg_orbit + 10);
  wait_xings(20);
  xch_expect_bad(1'b0, 1'b0, "played neighbour");
  l1_drain(60);
  log_check(1'b0);
  wait_xings(3);
endtask

// Group links in reset, in PRBS mode and under calibration while the group is played in a loop
// with every link valid. The real links must end as they would without playback: the calibration
// gives the result and LNK_CFG of a run without playback, and no flag or count is raised by the
// played words.
task test_spy_play_links();
  int group;
  int link_reset;
  int link_prbs;
  int link_cal;
  logic [31:0] last;
  logic [31:0] cfg;
  logic [31:0] data;
  int code;
  int frame;
  recal_bring_up(-1, -1);
  group = spy_groups() - 1;
  link_reset = 8 * group + 1;
  link_prbs = 8 * group + 3;
  link_cal = 8 * group + 6;

  recal_run(link_cal, RES_DONE, 1'b0, "without playback", 4);
  reg_read(REG_CAL_LAST, last);
  reg_read(lnk_addr(link_cal, LNK_CFG), cfg);
  spy_write_pattern(group, 8, 1'b1);
  clear_counts(all_links());
  clear_flags(all_links());
  reg_write(REG_SPY_CFG, 32'(spy_cfg(group, 1'b0, 1'b0, 1'b0, 1'b1, 0)));
  spy_cmd(SPY_CMD_PLAY);
  wait_xings(reg_orbit + 4);
  spy_expect_state(SPY_PLAYING, "group played");

  for (int i = 0; i < 8; i++) recal_played[8*group+i] = 1'b1;
  recal_run(link_cal, RES_DONE, 1'b0, "while played", 4);
  reg_read(REG_CAL_LAST, data);
  if (data != last) tb_error($sformatf("CAL_LAST %08h while played, %08h without playback", data, last));
  reg_read(lnk_addr(link_cal, LNK_CFG), data);
  if (data != cfg) tb_error($sformatf("link %0d LNK_CFG %08h while played, %08h without playback", link_cal, data, cfg));

  log_point("spy group link reset while played");
  log_dc(link_reset, 1'b1);
  lk_hold_reset[link_reset] = 1'b1;
  wait_xings(6);
  lk_hold_reset[link_reset] = 1'b0;
  wait_up(single(link_reset), 60, ok_flag);
  if (!ok_flag) tb_error("link in reset while played not up again");
  wait_xings(4);
  log_dc(link_reset, 1'b0);

  log_point("spy group link in PRBS mode while played");
  prbs_list.push_back(link_prbs);
  prbs_enter(link_prbs, 1'b0);
  prbs_wait_lock(20, ok_flag);
  if (!ok_flag) tb_error("played link not locked in PRBS mode");
  wait_xings(10);
  prbs_expect_status("PRBS while played", 1'b1, 1'b1);
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(1);
  prbs_expect_status("PRBS clear while played", 1'b1, 1'b0);
  wait_xings(8);
  prbs_snap_read("PRBS while played", 1'b1);
  prbs_leave(link_prbs);
  wait_up(single(link_prbs), 60, ok_flag);
  if (!ok_flag) tb_error("link not up after PRBS mode while played");
  wait_xings(4);
  log_dc(link_prbs, 1'b0);

  spy_expect_state(SPY_PLAYING, "after the link cases");
  spy_cmd(SPY_CMD_STOP);
  spy_wait_idle(3, "STOP");
  recal_played = '0;
  for (int i = 0; i < 8; i++) begin
    if (8 * group + i == link_reset || 8 * group + i == link_prbs) continue;
    expect_flags(8 * group + i, 4'h0, 4'hF, "played group");
    read_counts(8 * group + i, code, frame);
    if (code != 0 || frame != 0)
      tb_error($sformatf("played link %0d counts %0d code and %0d frame errors", 8 * group + i, code, frame));
  end
  wait_xings(20);
  l1_drain(120);
  log_check(1'b0);
endtask

// TWO-CHIP RING
// Each chip in turn plays group 0, which holds an edge link of both ends, with the cross-chip
// tables on RoIs 0 to 3, while the other chip runs live edge traffic.
task test_spy_ring(input int xings);
  int age;
  if (ring_chip < 0) begin
    tb_error("test needs the ring testbench");
    return;
  end
  ring_bring_up(age);
  for (int l = 0; l < nl; l++) lk_edge[l] = is_edge_link(l);
  cand_mode = MODE_EDGE;
  local_tables();
  ring_xch_tables(0);
  xch_set_cfg(3);
  ring_meet();
  wait_xings(2);
  xch_clear_errors();
  ring_meet();
  for (int player = 0; player < 2; player++) begin
    log_point($sformatf("spy ring, chip %0d plays", player));
    if (ring_chip == player) spy_write_pattern(0, SPY_DEPTH);
    ring_meet();
    log_check(1'b1);
    if (ring_chip == player) begin
      reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b0, 1'b1, 0)));
      spy_cmd(SPY_CMD_PLAY);
    end
    wait_xings(xings);
    if (ring_chip == player) begin
      spy_cmd(SPY_CMD_STOP);
      spy_wait_idle(3, "ring STOP");
    end
    ring_meet();
    log_check(1'b0);
    wait_xings(3);
  end
  xch_expect_bad(1'b0, 1'b0, "playback on the ring");
  l1_drain(60);
  ring_meet();
endtask

// SYSTEM RESET IN EACH MODE
// Each reset meets a recording, a playback waiting for its start or one playing, and the first
// access after it goes to one of the new registers or to the window.
task test_spy_reset();
  int age;
  logic [31:0] data;
  bit slverr;
  logic [15:0] addr;
  bit write;
  random_phases(1'b0);
  bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  spy_write_pattern(0, 4);
  reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b0, 1'b1, 0)));
  log_check(1'b1);
  spy_cmd(SPY_CMD_PLAY);
  wait_xings(reg_orbit + 10);
  spy_cmd(SPY_CMD_STOP);
  spy_wait_idle(3, "STOP before the resets");
  log_check(1'b0);
  wait_xings(3);
  for (int access = 0; access < 9; access++) begin
    case (access % 3)
      0: begin
        reg_write(REG_SPY_CFG, 32'(spy_cfg(access % spy_groups(), 1'b0, 1'b0, 1'b0, 1'b0, 5)));
        spy_cmd(SPY_CMD_ARM);
      end
      1: begin
        reg_write(REG_SPY_BCID, 32'hFFF);
        reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b1, 1'b0, 0)));
        spy_cmd(SPY_CMD_PLAY);
      end
      default: begin
        reg_write(REG_SPY_LEN, 32'd4);
        reg_write(REG_SPY_CFG, 32'(spy_cfg(0, 1'b0, 1'b0, 1'b0, 1'b1, 0)));
        spy_cmd(SPY_CMD_PLAY);
        wait_xings(reg_orbit + 2);
      end
    endcase
    wait_xings(2);
    log_point($sformatf("spy reset in mode %0d, first access %0d", access % 3, access));
    sys_reset_assert();
    repeat (5) @(posedge vif.clk_sys);
    sys_reset_release();
    write = access >= 6;
    case (access)
      0: addr = REG_SPY_CFG;
      1: addr = REG_SPY_BCID;
      2: addr = REG_SPY_LEN;
      3: addr = REG_SPY_STATUS;
      4: addr = REG_SPY_STICKY;
      5: addr = spy_word_addr(3, 2, 1'b1);
      6: addr = REG_SPY_CMD;
      7: addr = spy_word_addr(2, 6, 1'b1);
      default: addr = REG_SPY_CFG;
    endcase
    if (write) reg_write_status(addr, (addr == REG_SPY_CMD) ? 32'(SPY_CMD_STOP) : 32'h0001_0001, 4'hF, slverr);
    else apb_xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) tb_error($sformatf("first access to %04h after the reset has PSLVERR", addr));
    reg_read(REG_SPY_STATUS, data);
    if (data != 0) tb_error($sformatf("SPY_STATUS %08h after the reset", data));
    reg_read(REG_SPY_LEN, data);
    reg_read(REG_SPY_STICKY, data);
    ttc_enable = 1'b0;
    bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b0);
  end
  spy_read_entry(2);
  spy_read_entry(3);
endtask
