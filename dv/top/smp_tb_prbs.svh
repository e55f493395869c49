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
  linkset_t flagged;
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

  // A system reset alone sets no LINK_DOWN, not even in the two cycles after the release in
  // which RESET reads 1. Other flags of the realigned links are not judged here and are cleared.
  read_linkset(REG_LINK_FLAGGED, flagged);
  for (int l = 0; l < nl; l++) if (flagged[l]) expect_flags(l, 4'b0000, 4'b1000, "system reset in a PRBS test");
  clear_flags(all_links());
  prbs_mask_irq();
  l1_wait_filled();
  l1_quiet = 1'b0;
  log_check(1'b1);
endtask

// LINK RESET AROUND THE END OF PRBS MODE
localparam int RESET_NEVER = 0;  // frame mode, PRBS never set on the link
localparam int RESET_WINDOW = 1;  // reset a set number of link cycles after the PRBS clear
localparam int RESET_EXIT = 2;  // PRBS clear alone, no reset
localparam int RESET_AFTER = 3;  // frame mode again, well after the PRBS clear
localparam int RESET_PULSE = 4;  // PRBS clear and LNK_CMD.ALIGN before frame lock, no reset
localparam int RESET_OFFSETS = 9;
localparam int RESET_HOLD_EDGES = 6;
localparam logic [10:0] RESET_STATUS_BITS = 11'h2DF;  // every LNK_STATUS bit but ALIVE and the snapshot

bit rs_sweep;  // every link but rs_link must be in each TX used-link map
bit rs_active;  // a case is being recorded
int rs_link;
int rs_frames_seen;
int rs_map_errors;
longint rs_irq_edge;
longint rs_from_strobe;
bit rs_gone;
longint rs_rejoin_strobe;
longint rs_request_fs;
bit rs_request_reset;
bit rs_request_frames;
longint rs_reset_edge;
int rs_cases;
int rs_missed;
int rs_slow;

function string rs_kind_name(int kind);
  case (kind)
    RESET_NEVER: return "never";
    RESET_WINDOW: return "window";
    RESET_EXIT: return "exit";
    RESET_PULSE: return "pulse";
    default: return "after";
  endcase
endfunction

function longint rs_strobe_at(longint at_edge);
  return at_edge - longint'(pos_mod(int'(at_edge - longint'(ttc_shift)), int'(CYC)));
endfunction

// Time of a rising edge of a link clock, counted from the first at or after a time, on the grid
// of the link model.
function longint rs_link_edge_fs(int link, longint from_fs, int index);
  longint phase;
  longint first;
  phase = longint'(pos_mod(lk_phase[link], UI_PER_WORD)) * UI_FS;
  first = (from_fs <= phase) ? 0 : (from_fs - phase + WORD_FS - 1) / WORD_FS;
  return (first + longint'(index)) * WORD_FS + phase;
endfunction

// Other links in the map of every frame, and the first frame with the link back once it was out.
task rs_monitor();
  fork
    forever begin
      @(posedge vif.clk_sys);
      if (rs_active && vif.irq && rs_irq_edge < 0) rs_irq_edge = sys_edge;
      if (tx_frames != rs_frames_seen) begin
        rs_frames_seen = tx_frames;
        if (rs_sweep) begin
          for (int l = 0; l < nl; l++) begin
            if (l == rs_link || tx_last_map[l]) continue;
            rs_map_errors++;
            if (rs_map_errors <= 10)
              tb_error($sformatf("link %0d missing from the used-link map of the frame at edge %0d", l,
                                 tx_last_edge));
          end
        end
        if (rs_active && tx_last_edge - tx_start > rs_from_strobe) begin
          if (!tx_last_map[rs_link]) rs_gone = 1'b1;
          else if (rs_gone && rs_rejoin_strobe < 0) rs_rejoin_strobe = tx_last_edge - tx_start;
        end
      end
    end
  join_none
endtask

// The request is raised a quarter word after a rising edge of the link clock, so the link model
// asserts the reset at the falling edge of that cycle and the sender changes at the next word.
task rs_request(input int link, input longint at_fs, input bit reset, input bit frames);
  rs_link = link;
  rs_request_fs = at_fs;
  rs_request_reset = reset;
  rs_request_frames = frames;
  rs_reset_edge = -1;
  fork
    begin
      wait_until_fs(rs_request_fs);
      if (rs_request_frames) lk_prbs[rs_link] = 1'b0;
      if (rs_request_reset) begin
        lk_rst_edges[rs_link] = RESET_HOLD_EDGES;
        lk_rst_req[rs_link]++;
        rs_reset_edge = sys_edge;
      end
    end
  join_none
endtask

// Only byte 0 is written, so the admission of the link is not touched.
task rs_write_mode(input int link, input bit on);
  logic [31:0] data;
  bit slverr;
  data = {24'h0, 1'b0, 3'(cfg_delay[link]), prbs_pattern15[link], on, cfg_auto[link], cfg_mask[link]};
  reg_write_status(lnk_addr(link, LNK_CFG), data, 4'b0001, slverr);
  if (slverr) tb_error($sformatf("LNK_CFG byte 0 write of link %0d refused", link));
  prbs_mode[link] = on;
endtask

task rs_arm(input int link);
  rs_link = link;
  rs_irq_edge = -1;
  rs_gone = 1'b0;
  rs_rejoin_strobe = -1;
  rs_from_strobe = rs_strobe_at(sys_edge);
  rs_active = 1'b1;
endtask

// Status reads from the arm point until the link is back in the map and reads UP. LOCK before
// four frame periods after frames resume cannot be frame lock.
task rs_observe(input int link, input int kind, input int offset, input longint t0_edge,
                input longint early_from_fs);
  logic [31:0] status;
  logic [10:0] bits;
  logic [10:0] seen;
  logic [10:0] last;
  logic [3:0] flags;
  linkset_t flagged;
  string trace;
  longint limit;
  longint sample_fs;
  longint early_until_fs;
  longint reset_strobe;
  bit early_lock;
  bit admitted_low;
  int rejoin;
  int busy;
  int bound;
  int irq;
  seen = '0;
  last = '1;
  trace = "";
  early_lock = 1'b0;
  admitted_low = 1'b0;
  bits = '0;
  early_until_fs = rs_request_fs + 24 * WORD_FS;
  if (kind != RESET_EXIT && kind != RESET_PULSE)
    early_until_fs += longint'(RESET_HOLD_EDGES) * WORD_FS + WORD_FS;
  limit = sys_edge + 60 * CYC;
  while (sys_edge < limit) begin
    read_status(link, status);
    sample_fs = sys_edge_fs(sys_edge - 1);
    bits = status[10:0] & RESET_STATUS_BITS;
    seen |= bits;
    if (!bits[ST_ADMITTED]) admitted_low = 1'b1;
    if (bits[ST_LOCK] && sample_fs > early_from_fs && sample_fs < early_until_fs) early_lock = 1'b1;
    if (bits != last) trace = {trace, $sformatf(" %0d:%03h", sys_edge - 1 - t0_edge, bits)};
    last = bits;
    if (rs_rejoin_strobe >= 0 && bits[ST_UP]) break;
  end
  rs_active = 1'b0;

  // what software sees
  read_sticky(link, flags);
  read_linkset(REG_LINK_FLAGGED, flagged);
  flagged[link] = 1'b0;
  if (flagged != 0)
    tb_error($sformatf("other links flagged during the %s case of link %0d", rs_kind_name(kind), link));
  irq = int'(rs_irq_edge >= 0);
  reset_strobe = rs_strobe_at((rs_reset_edge < 0) ? t0_edge : rs_reset_edge);
  rejoin = (rs_rejoin_strobe < 0) ? -1 : int'((rs_rejoin_strobe - reset_strobe) / CYC);

  // Frame lock within five crossings of the first word, the request issued within two, the
  // busy time of the offset and the crossing after UP rises, with one crossing of margin. The
  // missed pulse adds its own busy time and two crossings.
  busy = 2 + pos_mod(6 - cfg_offset[link], 8);
  bound = 10 + busy;
  if (kind == RESET_PULSE) bound += busy + 2;
  $display("prbs: reset %s link %0d (%s) offset %s %s", rs_kind_name(kind), link, link_kind(link),
           (kind == RESET_WINDOW) ? $sformatf("%0d", offset) : "-",
           $sformatf("LINK_DOWN %0d irq %0d START_MISSED %0d rejoin %0d crossings, status seen %03h",
                     flags[STK_DOWN], irq, seen[ST_START_MISSED], rejoin, seen));
  $display("prbs: reset trace link %0d %s %s:%s", link, rs_kind_name(kind),
           (kind == RESET_WINDOW) ? $sformatf("%0d", offset) : "-", trace);
  rs_cases++;
  if (seen[ST_START_MISSED] && kind != RESET_PULSE) rs_missed++;

  // checks
  if (kind == RESET_EXIT) begin
    if (flags[STK_DOWN] || irq != 0)
      tb_error($sformatf("link %0d: LINK_DOWN %0d irq %0d after leaving PRBS mode without a reset", link,
                         flags[STK_DOWN], irq));
  end else if (!flags[STK_DOWN] || irq != 1) begin
    tb_error($sformatf("link %0d %s: LINK_DOWN %0d irq %0d, expected both set", link, rs_kind_name(kind),
                       flags[STK_DOWN], irq));
  end
  if (kind != RESET_EXIT && kind != RESET_PULSE && !seen[ST_RESET])
    tb_error($sformatf("link %0d %s reset: RESET never read 1", link, rs_kind_name(kind)));
  if (kind == RESET_PULSE && !seen[ST_START_MISSED])
    tb_error($sformatf("link %0d: a pulse before frame lock left START_MISSED at 0", link));
  if (kind != RESET_PULSE && seen[ST_START_MISSED])
    tb_error($sformatf("link %0d %s offset %0d: START_MISSED read 1, so a pulse came before frame lock", link,
                       rs_kind_name(kind), offset));
  if (early_lock)
    tb_error($sformatf("link %0d %s offset %0d: LOCK read 1 before four frame periods on the line", link,
                       rs_kind_name(kind), offset));
  if (seen[ST_PRBS_LOCK])
    tb_error($sformatf("link %0d %s offset %0d: PRBS_LOCK read 1 with PRBS clear", link, rs_kind_name(kind),
                       offset));
  if (admitted_low)
    tb_error($sformatf("link %0d %s offset %0d: ADMITTED read 0", link, rs_kind_name(kind), offset));
  if (rejoin < 1 || rejoin > bound || !bits[ST_UP]) begin
    rs_slow++;
    tb_error($sformatf("link %0d %s offset %0d: back in the map after %0d crossings, UP %0d, bound %0d", link,
                       rs_kind_name(kind), offset, rejoin, bits[ST_UP], bound));
  end
endtask

// One case of a kind above. A window case resets the link in the link cycle that starts at the
// given edge, counted from the first edge at or after the end of the completing cycle of the
// write that clears PRBS. The sender sends frames again from the reset on.
task rs_case(input int link, input int kind, input int offset);
  logic [31:0] status;
  longint t0_fs;
  longint t0_edge;
  bit ok;
  log_point($sformatf("PRBS reset %s link %0d offset %0d", rs_kind_name(kind), link, offset));
  clear_flags(all_links());
  wait_xings(1);
  if (vif.irq) tb_error($sformatf("irq high before the %s case of link %0d", rs_kind_name(kind), link));
  log_dc(link, 1'b1);
  rs_link = link;

  if (kind == RESET_WINDOW || kind == RESET_EXIT || kind == RESET_PULSE) begin
    prbs_list = '{link};
    rs_write_mode(link, 1'b1);
    wait_xings(1);
    prbs_sender(link, 1'b1, prbs_pattern15[link]);
    prbs_wait_lock(20, ok);
    if (!ok) tb_error($sformatf("PRBS checker of link %0d not locked", link));
    prbs_cmd(CMD_PRBS_CLEAR);
    wait_xings(2);
    prbs_snap_read($sformatf("link %0d before the clear", link), 1'b1);
    read_status(link, status);
    if (!status[ST_PRBS_LOCK]) tb_error($sformatf("link %0d PRBS_LOCK reads 0 before the clear", link));
    wait_cycle(tb_rand(11));
    rs_arm(link);
    rs_write_mode(link, 1'b0);
    t0_fs = now_fs();
    t0_edge = sys_edge;
    if (kind == RESET_WINDOW)
      rs_request(link, rs_link_edge_fs(link, t0_fs, offset) + WORD_FS / 4, 1'b1, 1'b1);
    else rs_request(link, rs_link_edge_fs(link, t0_fs, 0) + WORD_FS / 4, 1'b0, 1'b1);
    if (kind == RESET_PULSE) align_links(single(link));
    rs_observe(link, kind, offset, t0_edge, t0_fs);
  end else begin
    read_status(link, status);
    if (!status[ST_UP]) tb_error($sformatf("link %0d not up before its %s reset", link, rs_kind_name(kind)));
    wait_cycle(tb_rand(11));
    rs_arm(link);
    t0_fs = now_fs();
    t0_edge = sys_edge;
    rs_request(link, rs_link_edge_fs(link, t0_fs, 0) + WORD_FS / 4, 1'b1, 1'b0);
    rs_observe(link, kind, offset, t0_edge, rs_request_fs + WORD_FS / 4 + 4 * T_SYS_FS);
  end

  // the link back in traffic before the next case
  wait_up(single(link), 40, ok);
  if (!ok) begin
    align_links(single(link));
    wait_up(single(link), 40, ok);
    if (!ok) tb_error($sformatf("link %0d not up after its %s case", link, rs_kind_name(kind)));
  end
  wait_xings(2);
  log_dc(link, 1'b0);
  wait_xings(3);
endtask

task test_prbs_reset();
  int age;
  int links[2];
  test_name = "prbs_reset";
  log_line($sformatf("cfg 0 test %s", test_name));
  l1_quiet = 1'b1;
  random_phases(1'b0);
  bring_up(64, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  rs_monitor();
  if (nl > 24) links = '{29, num_barrel + 40};
  else links = '{2, num_barrel + 5};
  prbs_pattern15[links[0]] = 1'b0;
  prbs_pattern15[links[1]] = 1'b1;
  clear_flags(all_links());
  l1_wait_filled();
  l1_quiet = 1'b0;
  reg_write(REG_IRQ_MASK, 32'(1 << IRQ_LINK_DOWN));
  rs_sweep = 1'b1;

  foreach (links[i]) begin
    rs_case(links[i], RESET_NEVER, 0);
    for (int offset = 0; offset < RESET_OFFSETS; offset++) rs_case(links[i], RESET_WINDOW, offset);
    rs_case(links[i], RESET_EXIT, 0);
    wait_xings(4);
    rs_case(links[i], RESET_AFTER, 0);
    rs_case(links[i], RESET_PULSE, 0);
  end

  rs_sweep = 1'b0;
  $display("prbs: reset %0d cases, %0d with START_MISSED and no early pulse, %0d late or not back, %0d frames %s",
           rs_cases, rs_missed, rs_slow, rs_map_errors, "without another link");
  l1_drain(40);
  log_check(1'b0);
endtask

// TEST
task test_prbs(input int rounds);
  int age;
  int link;
  bit ok;
  logic [31:0] status;
  logic [31:0] data;
  linkset_t back;
  // The dispatch names the PRBS test only, so the reset sweep is selected by a plusarg.
  if ($test$plusargs("prbs_reset")) begin
    test_prbs_reset();
    return;
  end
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
