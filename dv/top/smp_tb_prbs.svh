// PRBS CHECKER AT THE TOP LEVEL

localparam logic [15:0] REG_PRBS_TIME_LO = 16'h0060;
localparam logic [15:0] REG_PRBS_TIME_HI = 16'h0064;
localparam int CMD_PRBS_CLEAR = 2;
localparam int CMD_PRBS_SNAP = 3;
localparam int ST_PRBS_LOCK = 9;
localparam int ST_PRBS_UNLOCKED = 10;
localparam int IRQ_LINK_DOWN = 5;

int prbs_list[$];  // links that run PRBS in this test
int prbs_witness[$];  // links in traffic whose event counts are followed
bit prbs_mode[MAX_LINKS];
bit prbs_pattern15[MAX_LINKS];
int prbs_sent_at_clear[MAX_LINKS];  // sender record at the last PRBS_CLEAR
int prbs_code_snap[MAX_LINKS];  // witness counts of the last snapshot
int prbs_fault_snap[MAX_LINKS];
bit prbs_irq_watch;
longint prbs_irq_edge = -1;
int prbs_intervals;
int prbs_exact;

// CONFIGURATION
// LNK_CFG is written whole from the shadow of smp_tb_regs with the two PRBS bits added.
task prbs_cfg(input int link, input bit on, input bit p15);
  logic [31:0] data;
  data = {4'h0, 12'(cfg_bofs[link]), 5'h0, 3'(cfg_offset[link]), 1'b0, 3'(cfg_delay[link]), p15, on,
          cfg_auto[link], cfg_mask[link]};
  wait_cycle(3);
  reg_write(lnk_addr(link, LNK_CFG), data);
  prbs_mode[link] = on;
  prbs_pattern15[link] = p15;
  log_point($sformatf("link %0d PRBS %0d pattern %0d", link, on, p15 ? 15 : 7));
endtask

// Commands are written with their first access cycle in cycle 4, away from the strobe edge
// that advances the time base, unless a test places it in the strobe cycle.
task prbs_cmd(input int bit_index, input bit in_strobe = 1'b0);
  wait_cycle(in_strobe ? 10 : 3);
  reg_write(REG_CMD, 32'(1 << bit_index));
  if (bit_index == CMD_PRBS_CLEAR) for (int l = 0; l < nl; l++) prbs_sent_at_clear[l] = lk_prbs_errored[l];
endtask

task prbs_error(input int link, input int kind, input logic [15:0] mask, input int words,
                input int every);
  lk_prbs_err_kind[link] = kind;
  lk_prbs_err_mask[link] = mask;
  lk_prbs_err_words[link] = words;
  lk_prbs_err_every[link] = every;
  lk_prbs_err_fs[link] = now_fs();
endtask

task prbs_sender(input int link, input bit on, input bit p15);
  lk_prbs15[link] = p15;
  lk_prbs[link] = on;
endtask

// STATUS
task prbs_wait_lock(input int xings, output bit ok);
  logic [31:0] status;
  longint limit;
  limit = sys_edge + longint'(xings * CYC);
  ok = 1'b0;
  while (sys_edge < limit) begin
    ok = 1'b1;
    foreach (prbs_list[i]) begin
      if (!prbs_mode[prbs_list[i]]) continue;
      read_status(prbs_list[i], status);
      if (!status[ST_PRBS_LOCK]) ok = 1'b0;
    end
    if (ok) return;
    wait_xings(1);
  end
endtask

// In PRBS mode LOCK, RUN and UP read 0, and so does LNK_BCID.
task prbs_expect_status(input string where, input bit lock, input bit unlocked);
  logic [31:0] status;
  logic [31:0] bcid;
  foreach (prbs_list[i]) begin
    if (!prbs_mode[prbs_list[i]]) continue;
    read_status(prbs_list[i], status);
    reg_read(lnk_addr(prbs_list[i], LNK_BCID), bcid);
    if (status[ST_PRBS_LOCK] != lock || status[ST_PRBS_UNLOCKED] != unlocked || status[ST_UP] ||
        status[ST_LOCK] || status[ST_RUN] || bcid != 0)
      tb_error($sformatf("%s: PRBS link %0d status %03h LNK_BCID %08h, expected PRBS_LOCK %0d, PRBS_UNLOCKED %0d",
                         where, prbs_list[i], status[10:0], bcid, lock, unlocked));
  end
endtask

// No PRBS link may raise LINK_DOWN, so irq stays low with only LINK_DOWN unmasked.
task prbs_expect_quiet(input string where);
  logic [3:0] flags;
  foreach (prbs_list[i]) begin
    read_sticky(prbs_list[i], flags);
    if (flags[STK_DOWN]) tb_error($sformatf("%s: PRBS link %0d has LINK_DOWN set", where, prbs_list[i]));
  end
  if (prbs_irq_edge >= 0) tb_error($sformatf("%s: irq high at edge %0d", where, prbs_irq_edge));
endtask

task prbs_irq_monitor();
  fork
    forever begin
      @(posedge vif.clk_sys);
      if (prbs_irq_watch && vif.irq && prbs_irq_edge < 0) prbs_irq_edge = sys_edge;
    end
  join_none
endtask

task prbs_mask_irq();
  reg_write(REG_IRQ_MASK, 32'(1 << IRQ_LINK_DOWN));
  prbs_irq_watch = 1'b1;
endtask

// SNAPSHOT AND READ
// The model in dv/model/smp_prbs_model.py checks every value read here. The testbench also
// compares the count with the sender record where the interval held no lock loss.
task prbs_snap_read(input string where, input bit exact, input bit in_strobe = 1'b0);
  logic [31:0] data;
  logic [31:0] time_lo;
  logic [31:0] time_hi;
  int sent;
  prbs_cmd(CMD_PRBS_SNAP, in_strobe);
  foreach (prbs_list[i]) begin
    if (!prbs_mode[prbs_list[i]]) continue;
    for (int poll = 0; poll < 50; poll++) begin
      read_status(prbs_list[i], data);
      if (!data[ST_SNAP_PEND]) break;
    end
    if (data[ST_SNAP_PEND]) tb_error($sformatf("%s: PRBS snapshot of link %0d never completed", where,
                                               prbs_list[i]));
  end
  reg_read(REG_PRBS_TIME_LO, time_lo);
  reg_read(REG_PRBS_TIME_HI, time_hi);
  $display("prbs: %s time base %0d words", where, {time_hi[15:0], time_lo});
  foreach (prbs_list[i]) begin
    if (!prbs_mode[prbs_list[i]]) continue;
    reg_read(lnk_addr(prbs_list[i], LNK_COUNT), data);
    sent = lk_prbs_errored[prbs_list[i]] - prbs_sent_at_clear[prbs_list[i]];
    $display("prbs: %s link %0d PRBS-%0d count %0d, sender made %0d errored words", where,
             prbs_list[i], prbs_pattern15[prbs_list[i]] ? 15 : 7, data[15:0], sent);
    if (exact && int'(data[15:0]) != sent)
      tb_error($sformatf("%s: link %0d counts %0d errored words, the sender made %0d", where,
                         prbs_list[i], data[15:0], sent));
  end
  prbs_intervals++;
  if (exact) prbs_exact++;
endtask

// Snapshot of the event counters of one link in traffic, compared with its sender.
task prbs_witness_counts(input int link, input string where);
  int code;
  int frame;
  read_counts(link, code, frame);
  prbs_code_snap[link] = code;
  prbs_fault_snap[link] = frame;
  if (code != ((lk_cnt_code[link] > 255) ? 255 : lk_cnt_code[link]) ||
      frame != ((lk_cnt_fault[link] > 255) ? 255 : lk_cnt_fault[link]))
    tb_error($sformatf("%s: link %0d counts %0d code and %0d frame errors, the sender made %0d and %0d",
                       where, link, code, frame, lk_cnt_code[link], lk_cnt_fault[link]));
endtask

// The hold register of a link in traffic must still show its last own snapshot.
task prbs_witness_held(input int link, input string where);
  logic [31:0] data;
  reg_read(lnk_addr(link, LNK_COUNT), data);
  if (int'(data[7:0]) != prbs_code_snap[link] || int'(data[15:8]) != prbs_fault_snap[link])
    tb_error($sformatf("%s: LNK_COUNT of link %0d reads %04h, its last snapshot was %02h%02h", where, link,
                       data[15:0], 8'(prbs_fault_snap[link]), 8'(prbs_code_snap[link])));
endtask

// Code errors on the witness links, away from any frame the test needs.
task prbs_witness_errors(input int words);
  foreach (prbs_witness[i]) begin
    lk_burst_len[prbs_witness[i]] = words;
    lk_burst_fs[prbs_witness[i]] = now_fs();
  end
  wait_xings(2);
endtask

// ERROR PATTERNS
// Errors that leave the checker locked: single words, two bits in a word, a periodic run,
// flags on one byte and an idle gap shorter than the loss count.
task prbs_locked_errors(input int link, input int round);
  int bit_index;
  bit_index = (round * 5 + link) % 16;
  case (round % 8)
    0: prbs_error(link, PRBS_FLIP, 16'h0001, 1, 1);
    1: prbs_error(link, PRBS_FLIP, 16'h8000, 1, 1);
    2: prbs_error(link, PRBS_FLIP, 16'h0180, 1, 1);
    3: prbs_error(link, PRBS_FLIP, 16'(1 << bit_index), 4, 11);
    4: prbs_error(link, PRBS_K, 16'h0002, 1, 1);
    5: prbs_error(link, PRBS_CODE, 16'h0001, 1, 1);
    6: prbs_error(link, PRBS_DISP, 16'h0002, 1, 1);
    default: prbs_error(link, PRBS_IDLE, 16'h0000, 2, 1);
  endcase
endtask

// Errors that lose lock: a burst, a long idle gap and a run of flag words.
task prbs_lossy_errors(input int link, input int round);
  case (round % 3)
    0: prbs_error(link, PRBS_FLIP, 16'h0421, 12, 1);
    1: prbs_error(link, PRBS_IDLE, 16'h0000, 40, 1);
    default: prbs_error(link, PRBS_CODE, 16'h0003, 20, 1);
  endcase
endtask

task prbs_run_locked(input int rounds);
  for (int round = 0; round < rounds; round++) begin
    foreach (prbs_list[i]) if (prbs_mode[prbs_list[i]]) prbs_locked_errors(prbs_list[i], round + i);
    wait_xings(5);
  end
endtask

task prbs_run_lossy(input int rounds);
  bit ok;
  for (int round = 0; round < rounds; round++) begin
    foreach (prbs_list[i]) if (prbs_mode[prbs_list[i]]) prbs_lossy_errors(prbs_list[i], round + i);
    wait_xings(8);
  end
  prbs_wait_lock(20, ok);
  if (!ok) tb_error("PRBS links not locked again after the bursts");
  wait_xings(2);
endtask

// START AND END
task prbs_enter(input int link, input bit p15);
  log_point($sformatf("PRBS on link %0d", link));
  prbs_cfg(link, 1'b1, p15);
  wait_xings(1);
  prbs_sender(link, 1'b1, p15);
endtask

// The sender goes back to frames first, so frame lock can start as soon as PRBS mode ends.
task prbs_leave(input int link);
  log_dc(link, 1'b1);
  prbs_sender(link, 1'b0, prbs_pattern15[link]);
  wait_xings(1);
  prbs_cfg(link, 1'b0, prbs_pattern15[link]);
endtask

// SYSTEM RESET AND RESTORE
task prbs_sys_reset();
  int saved_bofs[MAX_LINKS];
  int saved_delay[MAX_LINKS];
  int saved_offset[MAX_LINKS];
  int saved_orbit;
  int saved_bc_load;
  int saved_age;
  int saved_phase;
  bit saved_auto[MAX_LINKS];
  bit slverr;
  logic [31:0] data;
  linkset_t traffic;
  bit ok;
  int link;
  for (int l = 0; l < nl; l++) begin
    saved_bofs[l] = cfg_bofs[l];
    saved_delay[l] = cfg_delay[l];
    saved_offset[l] = cfg_offset[l];
    saved_auto[l] = cfg_auto[l];
  end
  saved_orbit = reg_orbit;
  saved_bc_load = reg_bc_load;
  saved_age = reg_trig_age;
  saved_phase = ttc_phase;
  l1_drain(40);
  log_check(1'b0);
  prbs_irq_watch = 1'b0;
  log_point("system reset in a PRBS test");
  sys_reset_assert();
  for (int l = 0; l < nl; l++) prbs_mode[l] = 1'b0;
  wait_xings(3);
  sys_reset_release();

  // first cycle after the release: the first PRBS link is put back at once
  link = prbs_list[0];
  cfg_auto[link] = saved_auto[link];
  cfg_delay[link] = saved_delay[link];
  cfg_offset[link] = saved_offset[link];
  cfg_bofs[link] = saved_bofs[link];
  prbs_mode[link] = 1'b1;
  data = {4'h0, 12'(cfg_bofs[link]), 5'h0, 3'(cfg_offset[link]), 1'b0, 3'(cfg_delay[link]),
          prbs_pattern15[link], 1'b1, cfg_auto[link], cfg_mask[link]};
  reg_write_status(lnk_addr(link, LNK_CFG), data, 4'hF, slverr);
  if (slverr) tb_error("LNK_CFG write in the first cycle after the system reset refused");
  reg_read(lnk_addr(link, LNK_CFG), data);
  if (!data[2]) tb_error($sformatf("LNK_CFG of link %0d reads %08h after a write in the first cycle", link, data));

  // configuration back, the other PRBS links in PRBS mode again
  reg_write(REG_TIM_CFG, 32'(saved_phase));
  set_global(saved_orbit, saved_bc_load, 0);
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++) reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  restore_isolation();
  traffic = all_links();
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = 1'b0;
    if (lk_prbs[l]) cfg_auto[l] = saved_auto[l];
    cfg_delay[l] = saved_delay[l];
    cfg_offset[l] = saved_offset[l];
    cfg_bofs[l] = saved_bofs[l];
  end
  foreach (prbs_list[i]) begin
    traffic[prbs_list[i]] = 1'b0;
    if (lk_prbs[prbs_list[i]]) prbs_cfg(prbs_list[i], 1'b1, prbs_pattern15[prbs_list[i]]);
  end
  for (int l = 0; l < nl; l++) if (traffic[l]) lnk_cfg_apply(l);
  for (int i = 0; i < 2 * orbit_len + 4 && timing_start < 0; i++) wait_xings(1);
  wait_xings(6);
  set_trig_age(saved_age);
  for (int l = 0; l < nl; l++) begin
    if (!traffic[l]) continue;
    cfg_auto[l] = 1'b1;
    lnk_cfg_apply(l);
  end
  align_links(traffic);
  wait_up(traffic, 40, ok);
  if (!ok) tb_error("links in traffic not up after the system reset");
  wait_xings(2);

  // Every link has LINK_DOWN from the two cycles after the release in which RESET reads 1,
  // the first PRBS link too, because its write is applied after them.
  clear_flags(all_links());
  prbs_mask_irq();
  l1_wait_filled();
  l1_quiet = 1'b0;
  log_check(1'b1);
endtask

// TEST
task test_prbs(input int rounds);
  int age;
  int link;
  bit ok;
  logic [31:0] status;
  logic [31:0] data;
  linkset_t back;
  l1_quiet = 1'b1;
  random_phases(1'b0);
  bring_up(64, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  prbs_irq_monitor();

  // both patterns on barrel and endcap links, and two links in traffic followed for their counts
  if (nl > 24) begin
    prbs_list = '{2, 29, num_barrel + 5, num_barrel + 40, num_barrel + 71};
    prbs_witness = '{3, num_barrel + 41};
  end else begin
    prbs_list = '{1, 6, num_barrel + 3, num_barrel + 12};
    prbs_witness = '{3, num_barrel + 7};
  end
  foreach (prbs_list[i]) prbs_pattern15[prbs_list[i]] = i % 2 == 1;

  // counts of the witnesses before any PRBS command
  clear_counts(all_links());
  prbs_witness_errors(3);
  foreach (prbs_witness[i]) prbs_witness_counts(prbs_witness[i], "before PRBS");
  clear_flags(all_links());
  l1_wait_filled();
  l1_quiet = 1'b0;

  // PRBS mode on, with AUTO kept on the first two links
  prbs_mask_irq();
  foreach (prbs_list[i]) begin
    cfg_auto[prbs_list[i]] = i < 2;
    prbs_enter(prbs_list[i], prbs_pattern15[prbs_list[i]]);
  end
  prbs_wait_lock(20, ok);
  if (!ok) tb_error("PRBS links not locked");
  wait_xings(8);
  prbs_expect_status("after lock", 1'b1, 1'b1);
  prbs_expect_quiet("PRBS mode on");

  // clear and snapshot act on PRBS links only
  log_point("PRBS clear");
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(1);
  prbs_expect_status("after clear", 1'b1, 1'b0);
  foreach (prbs_witness[i]) prbs_witness_counts(prbs_witness[i], "after PRBS_CLEAR");
  prbs_witness_errors(2);
  prbs_snap_read("clean interval", 1'b1);
  foreach (prbs_witness[i]) prbs_witness_held(prbs_witness[i], "after PRBS_SNAP");
  foreach (prbs_witness[i]) prbs_witness_counts(prbs_witness[i], "after PRBS_SNAP");

  // errors that leave the checker locked, counted word by word
  log_point("PRBS errors while locked");
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(2);
  prbs_run_locked(rounds);
  prbs_snap_read("errors while locked", 1'b1);
  prbs_expect_status("errors while locked", 1'b1, 1'b0);

  // bursts and idle gaps that lose lock, counted by the model
  log_point("PRBS lock loss");
  prbs_cmd(CMD_PRBS_CLEAR, 1'b1);
  wait_xings(2);
  prbs_run_lossy(3);
  reg_write(REG_LINK_CFG, 32'd2);
  wait_xings(1);
  prbs_run_locked(8);
  prbs_wait_lock(20, ok);
  if (!ok) tb_error("PRBS links not locked again with LOCK_LOSS 2");
  reg_write(REG_LINK_CFG, 32'd4);
  wait_xings(1);
  prbs_snap_read("lock loss", 1'b0);
  prbs_expect_status("lock loss", 1'b1, 1'b1);
  prbs_expect_quiet("lock loss");

  // a link reset alone, with a snapshot requested in the first cycle after it
  log_point("PRBS link reset");
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(2);
  link = prbs_list[1];
  lk_rst_edges[link] = 60;
  lk_rst_req[link]++;
  while (!lk_in_reset[link]) @(posedge vif.clk_sys);
  while (lk_in_reset[link]) @(posedge vif.clk_sys);
  reg_write(REG_CMD, 32'(1 << CMD_PRBS_SNAP));
  for (int poll = 0; poll < 50; poll++) begin
    read_status(link, status);
    if (!status[ST_SNAP_PEND]) break;
  end
  reg_read(lnk_addr(link, LNK_COUNT), data);
  if (status[ST_SNAP_PEND]) tb_error($sformatf("snapshot at the release of link %0d never completed", link));
  wait_xings(1);
  prbs_run_locked(2);
  prbs_wait_lock(20, ok);
  if (!ok) tb_error("PRBS link not locked after its reset");
  wait_xings(2);
  prbs_snap_read("link reset", 1'b0);
  prbs_expect_quiet("link reset");

  // a pulse on a link in PRBS mode misses its start and sets no LINK_DOWN
  log_point("PRBS pulse");
  link = prbs_list[3];
  align_links(single(link));
  wait_xings(12);
  read_status(link, status);
  if (!status[ST_START_MISSED] || status[ST_UP])
    tb_error($sformatf("pulse on PRBS link %0d: status %03h, expected START_MISSED and not UP", link,
                       status[10:0]));
  prbs_expect_quiet("pulse in PRBS mode");

  // pattern change while locked, sender and checker switched together
  log_point("PRBS pattern change");
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(2);
  link = prbs_list[2];
  prbs_cfg(link, 1'b1, !prbs_pattern15[link]);
  prbs_sender(link, 1'b1, prbs_pattern15[link]);
  prbs_wait_lock(20, ok);
  if (!ok) tb_error("PRBS link not locked after a pattern change");

  // the per-link clear and snapshot act on the errored-word count as well
  prbs_run_locked(2);
  reg_write(lnk_addr(prbs_list[0], LNK_COUNT), 32'h0);
  wait_xings(1);
  prbs_run_locked(1);
  reg_write(lnk_addr(prbs_list[1], LNK_CMD), 32'h2);
  for (int poll = 0; poll < 50; poll++) begin
    read_status(prbs_list[1], status);
    if (!status[ST_SNAP_PEND]) break;
  end
  reg_read(lnk_addr(prbs_list[1], LNK_COUNT), data);
  $display("prbs: LNK_CMD.SNAP of link %0d reads %0d", prbs_list[1], data[15:0]);
  wait_xings(2);
  prbs_snap_read("pattern change", 1'b0, 1'b1);

  // system reset alone
  prbs_sys_reset();
  prbs_wait_lock(20, ok);
  if (!ok) tb_error("PRBS links not locked after the system reset");
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(2);
  prbs_run_locked(rounds / 2);
  prbs_snap_read("after system reset", 1'b1);
  prbs_expect_quiet("after system reset");

  // PRBS mode ends: AUTO links rejoin alone, the others after LNK_CMD.ALIGN
  log_point("PRBS mode ends");
  foreach (prbs_witness[i]) prbs_witness_counts(prbs_witness[i], "before leaving");
  back = '0;
  foreach (prbs_list[i]) begin
    back[prbs_list[i]] = 1'b1;
    prbs_leave(prbs_list[i]);
  end
  wait_xings(16);
  foreach (prbs_list[i]) begin
    read_status(prbs_list[i], status);
    if (status[ST_UP] != cfg_auto[prbs_list[i]])
      tb_error($sformatf("link %0d with AUTO %0d reads UP %0d after PRBS mode", prbs_list[i],
                         cfg_auto[prbs_list[i]], status[ST_UP]));
  end
  foreach (prbs_list[i]) if (!cfg_auto[prbs_list[i]]) align_links(single(prbs_list[i]));
  wait_up(back, 40, ok);
  if (!ok) tb_error("links not up again after PRBS mode");
  wait_xings(2);
  prbs_expect_quiet("after PRBS mode");
  foreach (prbs_list[i]) log_dc(prbs_list[i], 1'b0);
  wait_xings(20);
  foreach (prbs_witness[i]) prbs_witness_counts(prbs_witness[i], "end");

  // no link in PRBS mode: the time base stands and the commands leave every link alone
  log_point("PRBS commands without PRBS links");
  prbs_cmd(CMD_PRBS_CLEAR);
  wait_xings(4);
  prbs_snap_read("no PRBS link", 1'b0);
  foreach (prbs_witness[i]) prbs_witness_held(prbs_witness[i], "PRBS_SNAP without PRBS links");
  foreach (prbs_witness[i]) prbs_witness_counts(prbs_witness[i], "PRBS_CLEAR without PRBS links");
  l1_drain(40);
  log_check(1'b0);
  $display("prbs: %0d intervals read, %0d of them compared with the sender record", prbs_intervals,
           prbs_exact);
endtask
