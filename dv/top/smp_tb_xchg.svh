// EXCHANGE REGISTERS AND WORD
localparam logic [15:0] REG_IRQ_STAT = 16'h0038;
localparam logic [15:0] REG_XCH_CFG = 16'h006C;
localparam logic [15:0] REG_XCH_CNT = 16'h0070;
localparam logic [15:0] XCH_OVL_BASE = 16'h5C00;
localparam logic [15:0] XCH_ISO_BASE = 16'h5C80;
localparam int XCH_ISO_LSB = 32;
localparam int XCH_BCID_LSB = 40;
localparam int XCH_MARK = 52;
localparam int XCH_END = 53;
localparam int XCH_PLAYED = 54;
localparam int XCH_CRC_LSB = 55;
localparam int XCH_USED_LSB = 45;  // TX1 word 0, lower end, upper end one above

// CROSS-CHIP TABLES AS WRITTEN, entry e of edge boundary k of end x at (4*x + k)*2 + e
int xch_ovl_shadow[16];
int xch_iso_shadow[16];
int xch_cfg_shadow;

// GEOMETRY
function int edge_link(int x, int k);
  int hb;
  int he;
  hb = num_barrel / 2;
  he = num_endcap / 2;
  case (k)
    0: return (x != 0) ? hb - 1 : 0;
    1: return (x != 0) ? num_barrel - 1 : hb;
    2: return (x != 0) ? num_barrel + he - 1 : num_barrel;
    default: return (x != 0) ? num_barrel + num_endcap - 1 : num_barrel + he;
  endcase
endfunction

function bit is_edge_link(int link);
  for (int x = 0; x < 2; x++) for (int k = 0; k < 4; k++) if (edge_link(x, k) == link) return 1'b1;
  return 1'b0;
endfunction

function int link_slots(int link);
  return (link < num_barrel) ? 2 : 4;
endfunction

function int cand_index(int link, int slot);
  return (link < num_barrel) ? 2 * link + slot : 2 * num_barrel + 4 * (link - num_barrel) + slot;
endfunction

// The boundaries from sector H-1 to sector 0 of a ring, disabled on chips that exchange.
function bit wrap_boundary(int boundary);
  if (boundary < num_barrel) return boundary % (num_barrel / 2) == num_barrel / 2 - 1;
  if (boundary < num_barrel + num_endcap)
    return (boundary - num_barrel) % (num_endcap / 2) == num_endcap / 2 - 1;
  return 1'b0;
endfunction

// CROSS-CHIP REGISTERS
function int xch_entry(int roi, bit enable);
  return (int'(enable) << 16) | (roi & 255);
endfunction

function logic [15:0] xch_addr(bit iso, int x, int k, int e);
  return (iso ? XCH_ISO_BASE : XCH_OVL_BASE) + 16'(4 * ((4 * x + k) * 2 + e));
endfunction

task xch_write(input bit iso, input int x, input int k, input int e, input int value);
  if (iso) xch_iso_shadow[(4*x+k)*2+e] = value;
  else xch_ovl_shadow[(4*x+k)*2+e] = value;
  reg_write(xch_addr(iso, x, k, e), 32'(value));
endtask

task xch_set_cfg(input int value);
  reg_write(REG_XCH_CFG, 32'(value));
  xch_cfg_shadow = value;
endtask

task xch_clear_tables();
  for (int i = 0; i < 16; i++) begin
    if (xch_ovl_shadow[i] != 0) xch_write(1'b0, i / 8, (i / 2) % 4, i % 2, 0);
    if (xch_iso_shadow[i] != 0) xch_write(1'b1, i / 8, (i / 2) % 4, i % 2, 0);
  end
endtask

// After a system reset, which clears the tables and XCH_CFG.
task xch_restore();
  for (int i = 0; i < 16; i++) begin
    if (xch_ovl_shadow[i] != 0) reg_write(xch_addr(1'b0, i / 8, (i / 2) % 4, i % 2), 32'(xch_ovl_shadow[i]));
    if (xch_iso_shadow[i] != 0) reg_write(xch_addr(1'b1, i / 8, (i / 2) % 4, i % 2), 32'(xch_iso_shadow[i]));
  end
  if (xch_cfg_shadow != 0) reg_write(REG_XCH_CFG, 32'(xch_cfg_shadow));
endtask

task xch_read_back();
  logic [31:0] data;
  bit slverr;
  for (int i = 0; i < 16; i++) begin
    reg_read(XCH_OVL_BASE + 16'(4 * i), data);
    if (int'(data) != xch_ovl_shadow[i]) tb_error($sformatf("cross-chip overlap entry %0d reads %08h", i, data));
    reg_read(XCH_ISO_BASE + 16'(4 * i), data);
    if (int'(data) != xch_iso_shadow[i]) tb_error($sformatf("cross-chip isolation entry %0d reads %08h", i, data));
  end
  reg_read(REG_XCH_CFG, data);
  if (int'(data) != xch_cfg_shadow) tb_error($sformatf("XCH_CFG reads %08h", data));

  // byte strobes, bits above the fields and the space after the tables
  reg_write_status(XCH_OVL_BASE + 16'd4, 32'hFFFF_FFFF, 4'h4, slverr);
  reg_read(XCH_OVL_BASE + 16'd4, data);
  if (data != 32'(xch_ovl_shadow[1] | 32'h0001_0000)) tb_error($sformatf("strobed entry reads %08h", data));
  reg_write(XCH_OVL_BASE + 16'd4, 32'(xch_ovl_shadow[1]));
  reg_read(XCH_ISO_BASE + 16'd64, data);
  if (data != 0) tb_error($sformatf("%04h beyond the tables reads %08h", XCH_ISO_BASE + 16'd64, data));
  reg_read(16'h5CFC, data);
  reg_read(ISO_SELF_BASE + 16'd16, data);
endtask

// Clears XCH_CNT and the two STICKY flags.
task xch_clear_errors();
  reg_write(REG_XCH_CNT, 32'h0);
  reg_write(REG_STICKY, 32'hC);
endtask

// Reads XCH_CNT, STICKY and IRQ_STATUS and checks which ends counted bad crossings.
task xch_expect_bad(input bit lower, input bit upper, input string where);
  logic [31:0] count;
  logic [31:0] sticky;
  logic [31:0] irq_status;
  reg_read(REG_XCH_CNT, count);
  reg_read(REG_STICKY, sticky);
  reg_read(REG_IRQ_STAT, irq_status);
  if ((count[15:0] != 0) != lower || (count[31:16] != 0) != upper)
    tb_error($sformatf("%s: XCH_CNT reads %08h, expected bad crossings lower %0d upper %0d", where, count, lower, upper));
  if (sticky[2] != lower || sticky[3] != upper)
    tb_error($sformatf("%s: STICKY reads %08h, expected XL_ERR %0d XU_ERR %0d", where, sticky, lower, upper));
  if (irq_status[11] != sticky[2] || irq_status[12] != sticky[3])
    tb_error($sformatf("%s: IRQ_STATUS reads %08h with STICKY %08h", where, irq_status, sticky));
  $display("xchg: %s: XCH_CNT lower %0d upper %0d", where, count[15:0], count[31:16]);
endtask

// A transfer whose setup phase is cycle n - 2 completes in cycle n.
task xch_write_in_cycle(input logic [15:0] addr, input int value, input int cycle);
  bit slverr;
  @(posedge vif.clk_sys);
  while (grid_cycle(sys_edge) != pos_mod(cycle - 2, 11)) @(posedge vif.clk_sys);
  reg_write_status(addr, 32'(value), 4'hF, slverr);
  if (slverr) tb_error($sformatf("exchange write %04h refused", addr));
  if (grid_cycle(sys_edge - 1) != cycle)
    tb_error($sformatf("exchange write %04h completed in cycle %0d, not %0d", addr, grid_cycle(sys_edge - 1), cycle));
endtask

// IRQ PIN
// irq is a register, so it is sampled at the falling edge, and each change goes to stim.log,
// where the model checks it in every cycle.
int xch_irq_mask;

task xch_set_irq_mask(input int value);
  reg_write(REG_IRQ_MASK, 32'(value));
  xch_irq_mask = value;
endtask

task xch_irq_monitor();
  int level;
  level = -1;
  forever begin
    @(negedge vif.clk_sys);
    if (int'(vif.irq) != level) begin
      level = int'(vif.irq);
      log_line($sformatf("xirq %0d 0 %0d", now_fs(), level));
    end
  end
endtask

// Reads the count and the flags for the model, then clears the flag of the end whose IRQ_MASK
// bit is clear first and the other second, each with its own W1C, so that irq falls at the
// second. Then XCH_CNT.
task xch_clear_in_turn();
  logic [31:0] data;
  bit lower_first;
  reg_read(REG_XCH_CNT, data);
  reg_read(REG_STICKY, data);
  reg_read(REG_IRQ_STAT, data);
  lower_first = (xch_irq_mask & 32'h0800) == 0;
  reg_write(REG_STICKY, lower_first ? 32'h4 : 32'h8);
  reg_write(REG_STICKY, lower_first ? 32'h8 : 32'h4);
  reg_write(REG_XCH_CNT, 32'h0);
endtask

// ACCESS IN THE FIRST CYCLE AFTER THE RELEASE
// sys_reset_release returns at the edge that starts the first cycle after the release.
localparam int FIRST_NONE = -1;
localparam int FIRST_CFG_WRITE = 0;
localparam int FIRST_CFG_READ = 1;
localparam int FIRST_CNT_WRITE = 2;
localparam int FIRST_CNT_READ = 3;
localparam int FIRST_OVL_WRITE = 4;  // upper end, boundary 3, entry 1
localparam int FIRST_ISO_WRITE = 5;

task xch_first_cycle(input int access);
  logic [31:0] data;
  logic [15:0] addr;
  bit slverr;
  bit write;
  int value;
  longint setup;
  string what;
  string kind;
  write = access == FIRST_CFG_WRITE || access == FIRST_CNT_WRITE || access == FIRST_OVL_WRITE ||
      access == FIRST_ISO_WRITE;
  if (write) kind = "write";
  else kind = "read";
  case (access)
    FIRST_CFG_WRITE, FIRST_CFG_READ: begin
      addr = REG_XCH_CFG;
      value = xch_cfg_shadow;
      what = "XCH_CFG";
    end
    FIRST_CNT_WRITE, FIRST_CNT_READ: begin
      addr = REG_XCH_CNT;
      value = 0;
      what = "XCH_CNT";
    end
    default: begin
      addr = xch_addr(access == FIRST_ISO_WRITE, 1, 3, 1);
      value = xch_entry('h5A + access, 1'b0);
      what = $sformatf("cross-chip entry %04h", addr);
      if (access == FIRST_ISO_WRITE) xch_iso_shadow[15] = value;
      else xch_ovl_shadow[15] = value;
    end
  endcase

  setup = sys_edge;
  if (write) reg_write_status(addr, 32'(value), 4'hF, slverr);
  else apb_xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  if (sys_edge - setup != 3)
    tb_error($sformatf("%s %s with its setup phase in the first cycle after the release took %0d wait states",
                       what, kind, sys_edge - setup - 2));
  if (slverr) tb_error($sformatf("%s %s in the first cycle after the release has PSLVERR", what, kind));
  $display("xchg: %s %s in the first cycle after the release, %0d wait state(s)", what, kind, sys_edge - setup - 2);

  // reset values, or the value written
  if (write && addr != REG_XCH_CNT) reg_read(addr, data);
  if (!write) value = 0;
  if (addr != REG_XCH_CNT && int'(data) != value)
    tb_error($sformatf("%s reads %08h after the first-cycle access, expected %08h", what, data, value));
endtask

// FIRST FRAME
// Call with tx_keep set from before the first BCR.
function void check_first_frame();
  longint first;
  bit found;
  first = timing_start + 1 + longint'(ttc_phase);
  found = 1'b0;
  foreach (tx_kept_edge[i]) begin
    if (found || tx_kept_edge[i] <= timing_start) continue;
    found = 1'b1;
    $display("xchg: trigger-path latency %0d cycles, first frame at edge %0d", tx_kept_edge[i] - first,
             tx_kept_edge[i]);
    if (tx_kept_edge[i] - first != tx_start)
      tb_error($sformatf("first TX frame %0d cycles after the first strobe, expected %0d", tx_kept_edge[i] - first,
                         tx_start));
  end
  if (!found) tb_error("no TX frame after the first BCR");
  tx_keep = 1'b0;
  tx_kept_edge.delete();
  tx_kept_words.delete();
endfunction

// CANDIDATES OF THE EDGE LINKS
function void force_cand(int link, int slot, int pt, int roi);
  lk_force[link][slot] = 1'b1;
  lk_force_word[link][slot] = {4'h0, 4'(pt), 8'(roi)};
endfunction

function void force_edges_quiet();
  for (int x = 0; x < 2; x++)
    for (int k = 0; k < 4; k++)
      for (int s = 0; s < link_slots(edge_link(x, k)); s++) force_cand(edge_link(x, k), s, 0, 0);
endfunction

function void release_forces();
  for (int l = 0; l < nl; l++) for (int s = 0; s < 4; s++) lk_force[l][s] = 1'b0;
endfunction

// EXPECTED OUTPUT OF DIRECTED CASES
// Only the edge links are used in the directed cases, so every candidate that is not vetoed
// is among the 16 sent.
localparam int EXP_ABSENT = 0;
localparam int EXP_ISOLATED = 1;
localparam int EXP_NOT_ISO = 2;
localparam int EXP_PRESENT = 3;
int exp_index[$];
int exp_state[$];
int exp_used = -1;  // TX1 word 0 bits 46:45, -1 unchecked

function void expect_cand(int link, int slot, int state);
  exp_index.push_back(cand_index(link, slot));
  exp_state.push_back(state);
endfunction

function string exp_name(int state);
  case (state)
    EXP_ABSENT: return "absent";
    EXP_ISOLATED: return "present, isolated";
    EXP_NOT_ISO: return "present, not isolated";
    default: return "present";
  endcase
endfunction

// Takes the frames of the next crossings and checks the expectations against every one.
task check_frames(input string what, input int xings);
  logic [22*64-1:0] bits;
  logic [31:0] field;
  int state;
  int wrong;
  tx_kept_edge.delete();
  tx_kept_words.delete();
  tx_keep = 1'b1;
  wait_xings(xings);
  tx_keep = 1'b0;
  if (tx_kept_edge.size() < xings - 1) tb_error($sformatf("%s: %0d TX frames in %0d crossings", what, tx_kept_edge.size(), xings));
  wrong = 0;
  foreach (tx_kept_words[f]) begin
    bits = tx_kept_words[f];
    foreach (exp_index[i]) begin
      state = EXP_ABSENT;
      for (int p = 0; p < 16; p++) begin
        field = bits[32*p+:32];
        if (field != 0 && int'(field[24:16]) == exp_index[i]) state = field[25] ? EXP_NOT_ISO : EXP_ISOLATED;
      end
      if (exp_state[i] == EXP_PRESENT ? state == EXP_ABSENT : state != exp_state[i]) begin
        if (wrong < 8)
          tb_error($sformatf("%s: frame at edge %0d: candidate %0d %s, expected %s", what, tx_kept_edge[f],
                             exp_index[i], exp_name(state), exp_name(exp_state[i])));
        wrong++;
      end
    end
    if (exp_used >= 0 && int'(bits[64*11+XCH_USED_LSB+:2]) != exp_used) begin
      if (wrong < 8)
        tb_error($sformatf("%s: frame at edge %0d: exchange used %02b, expected %02b", what, tx_kept_edge[f],
                           bits[64*11+XCH_USED_LSB+:2], 2'(exp_used)));
      wrong++;
    end
  end
  $display("xchg: %s: %0d frames, %0d expectations each, %0d wrong", what, tx_kept_edge.size(), exp_index.size(),
           wrong);
  tx_kept_edge.delete();
  tx_kept_words.delete();
endtask

function void clear_expect();
  exp_index.delete();
  exp_state.delete();
  exp_used = -1;
endfunction

// RING MEETING POINTS
// Both chips run the same test sequence, each doing its own part between meeting points.
// Both leave a meeting point at the same clk_sys edge.
task ring_meet();
  int peer;
  longint leave;
  peer = 1 - ring_chip;
  meet_count[ring_chip]++;
  meet_edge[ring_chip] = sys_edge;
  while (meet_count[peer] < meet_count[ring_chip]) @(posedge vif.clk_sys);
  leave = ((meet_edge[0] > meet_edge[1]) ? meet_edge[0] : meet_edge[1]) + 2;
  while (sys_edge < leave) @(posedge vif.clk_sys);
endtask

// Draws that both chips make alike.
function int ring_draw(int a, int b, int range);
  return int'(mix64(mix64(mix64(64'(ring_seed) ^ 64'(a)) ^ 64'(b)) ^ 64'h5843) % longint'(range));
endfunction

// Both chips share the timing settings and end at one TRIG_AGE, the largest minimum-latency
// age of their links.
task ring_bring_up(output int age);
  random_phases(1'b0);
  tx_kept_edge.delete();
  tx_kept_words.delete();
  tx_keep = 1'b1;
  bring_up(40, ring_draw(1, 0, 4), ring_draw(2, 0, 10), 0, 1'b0);
  check_first_frame();
  cal_write_side(all_links());
  check_cal_done(all_links(), "write side");
  check_arm_position(all_links());
  cal_read_minlat(all_links());
  check_cal_done(all_links(), "read side");
  shared[ring_chip][0] = max_age(all_links());
  ring_meet();
  age = (shared[0][0] > shared[1][0]) ? shared[0][0] : shared[1][0];
  for (int l = 0; l < nl; l++) begin
    lk_label[l] += age - cal_age_min[l];
    cal_age_min[l] = age;
    cfg_bofs[l] = age;
  end
  cal_report(all_links());
  go_operational(all_links(), age, '0);
  ring_meet();
endtask

// Random overlap and isolation tables with the wrap boundaries disabled.
task local_tables();
  int value;
  for (int e = 0; e < 2 * num_bounds(); e++) begin
    value = wrap_boundary(e / 2) ? 0 : (tb_rand(2) << 16) | (tb_rand(4) << 8) | tb_rand(4);
    if (value != ovl_shadow[e]) begin
      ovl_shadow[e] = value;
      reg_write(OVL_BASE + 16'(4 * e), 32'(value));
    end
  end
  program_isolation(1'b1);
  for (int b = 0; b < num_bounds(); b++)
    for (int e = 0; e < 2; e++) if (wrap_boundary(b) && iso_shadow[2*b+e] != 0) iso_write_bound(b, e, 0);
endtask

// Random cross-chip entries. Entry e of boundary k is enabled on both chips or on neither,
// and ROI_LOCAL comes from the RoIs that MODE_ISO sends most.
task ring_xch_tables(input int round);
  int pair;
  for (int x = 0; x < 2; x++) begin
    pair = (x != 0) ? ring_chip : 1 - ring_chip;
    for (int k = 0; k < 4; k++) begin
      for (int e = 0; e < 2; e++) begin
        xch_write(1'b0, x, k, e, xch_entry(tb_rand(4), ring_draw(100 + round, 8 * pair + 2 * k + e, 4) != 0));
        xch_write(1'b1, x, k, e, xch_entry(tb_rand(4), ring_draw(200 + round, 8 * pair + 2 * k + e, 2) == 0));
      end
    end
  end
  iso_write_pt_min(ring_draw(300 + round, 0, 6));
endtask

// RANDOM TRAFFIC ON A RING OF TWO
task test_xchg_ring(input int rounds, input int xings);
  int age;
  if (ring_chip < 0) begin
    tb_error("test needs the ring testbench");
    return;
  end
  ring_bring_up(age);
  for (int l = 0; l < nl; l++) lk_edge[l] = is_edge_link(l);
  for (int round = 0; round < rounds; round++) begin
    // every link dense, or the edge links alone, where more of their candidates are sent
    cand_mode = (round % 2 == 0) ? MODE_ISO : MODE_EDGE;
    log_point($sformatf("cross-chip tables, round %0d", round));
    local_tables();
    ring_xch_tables(round);
    if (round == 0) xch_set_cfg(3);
    ring_meet();

    // both chips count bad crossings until both have enabled the exchange
    if (round == 0) begin
      wait_xings(2);
      xch_clear_errors();
    end
    run_checked(xings);
    ring_meet();
  end
  xch_expect_bad(1'b0, 1'b0, "random traffic");
  xch_read_back();
  l1_drain(60);
  ring_meet();
endtask

// DIRECTED CASES ON A RING OF TWO
// Each case places candidates and entries by chip. A chip applies only its own part, so both
// chips run the same code.
int keep_delay[MAX_LINKS];
int keep_offset[MAX_LINKS];
int keep_bofs[MAX_LINKS];
linkset_t keep_mask;

function void place(int chip, int x, int k, int slot, int pt, int roi);
  if (chip == ring_chip) force_cand(edge_link(x, k), slot, pt, roi);
endfunction

task place_entry(input int chip, input bit iso, input int x, input int k, input int e, input int roi);
  if (chip == ring_chip) xch_write(iso, x, k, e, xch_entry(roi, 1'b1));
endtask

function void expect_at(int chip, int x, int k, int slot, int state);
  if (chip == ring_chip) expect_cand(edge_link(x, k), slot, state);
endfunction

// Candidate u at the upper end of chip up and candidate l at the lower end of the other chip,
// facing it at boundary k, paired by entry e of both.
task pair_case(input int up, input int k, input bit iso, input int e, input int slot_u, input int pt_u,
               input int slot_l, input int pt_l, input int pt_min);
  int roi_u;
  int roi_l;
  int low;
  low = 1 - up;
  roi_u = 16 + 16 * k + 2 * e + int'(iso) * 8;
  roi_l = roi_u + 1;
  place(up, 1, k, slot_u, pt_u, roi_u);
  place(low, 0, k, slot_l, pt_l, roi_l);
  place_entry(up, iso, 1, k, e, roi_u);
  place_entry(low, iso, 0, k, e, roi_l);
  if (iso) begin
    expect_at(up, 1, k, slot_u, (pt_l >= pt_min) ? EXP_NOT_ISO : EXP_ISOLATED);
    expect_at(low, 0, k, slot_l, (pt_u >= pt_min) ? EXP_NOT_ISO : EXP_ISOLATED);
  end else begin
    expect_at(up, 1, k, slot_u, (pt_u <= pt_l) ? EXP_ABSENT : EXP_PRESENT);
    expect_at(low, 0, k, slot_l, (pt_u <= pt_l) ? EXP_PRESENT : EXP_ABSENT);
  end
endtask

// Candidate c of pt 8 at end xc of chip chip_c matches entries 0 and 1 of boundary k. Facing
// it, d0 of pt 12 matches entry 0 and d1 of pt 3 entry 1. c loses to d0 and d1 loses to c.
task multi_case(input int chip_c, input int xc, input int k);
  int chip_d;
  int xd;
  int roi;
  chip_d = 1 - chip_c;
  xd = 1 - xc;
  roi = 100 + 8 * k;
  place(chip_c, xc, k, 0, 8, roi);
  place_entry(chip_c, 1'b0, xc, k, 0, roi);
  place_entry(chip_c, 1'b0, xc, k, 1, roi);
  place(chip_d, xd, k, 0, 12, roi + 1);
  place(chip_d, xd, k, 1, 3, roi + 2);
  place_entry(chip_d, 1'b0, xd, k, 0, roi + 1);
  place_entry(chip_d, 1'b0, xd, k, 1, roi + 2);
  expect_at(chip_c, xc, k, 0, EXP_ABSENT);
  expect_at(chip_d, xd, k, 0, EXP_PRESENT);
  expect_at(chip_d, xd, k, 1, EXP_ABSENT);
endtask

// Ends a case: edge links quiet again, entries cleared, both chips met.
task case_end();
  clear_expect();
  force_edges_quiet();
  xch_clear_tables();
  ring_meet();
endtask

// Frames are read a few crossings after their candidates were built, and leave TX_START
// cycles after that.
task case_settle();
  ring_meet();
  wait_xings(6);
endtask

// The pair that stays in place through the fault cases: a tie at boundary 0, lost by the upper
// end of chip 0.
task standing_pair();
  pair_case(0, 0, 1'b0, 0, 0, 9, 0, 9, 16);
endtask

// System reset of this chip in traffic, then the registers again and a new alignment. The BCR
// is held back until PHASE_ADJ is written. An access other than FIRST_NONE has its setup phase
// in the first cycle after the release.
task ring_restart(input int phase_adj, input int shift, input int first_access = FIRST_NONE);
  int orbit;
  int bc_load;
  int age;
  for (int l = 0; l < nl; l++) begin
    keep_delay[l] = cfg_delay[l];
    keep_offset[l] = cfg_offset[l];
    keep_bofs[l] = cfg_bofs[l];
    keep_mask[l] = cfg_mask[l];
  end
  orbit = reg_orbit;
  bc_load = reg_bc_load;
  age = reg_trig_age;
  log_check(1'b0);
  ttc_bcr_enable = 1'b0;
  wait_cycle(5);
  log_point($sformatf("system reset, then PHASE_ADJ %0d and strobe %0d cycles from the grid", phase_adj, shift));
  sys_reset_assert();
  wait_xings(4);
  sys_reset_release();
  if (first_access != FIRST_NONE) xch_first_cycle(first_access);
  reg_write(REG_TIM_CFG, 32'(phase_adj));
  ttc_phase = phase_adj;
  ttc_shift = shift;
  set_global(orbit, bc_load, 0);
  for (int e = 0; e < 2 * num_bounds(); e++) if (ovl_shadow[e] != 0) reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  restore_isolation();
  xch_restore();
  if (xch_irq_mask != 0) reg_write(REG_IRQ_MASK, 32'(xch_irq_mask));

  // the first crossings after the BCR are checked, so that the model sees the received word
  // ignored in the first one
  log_check(1'b1);
  ttc_bcr_enable = 1'b1;
  for (int i = 0; i < 2 * orbit_len + 4 && timing_start < 0; i++) wait_xings(1);
  if (timing_start < 0) tb_error("no BCR after the system reset");
  wait_xings(2);
  log_check(1'b0);

  // auto-realign requests are pending from the reset until the timing unit runs, and a
  // WR_DELAY change is refused until their pulses are no longer busy
  wait_xings(3);
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = 1'b0;
    cfg_delay[l] = keep_delay[l];
    cfg_offset[l] = keep_offset[l];
    cfg_bofs[l] = keep_bofs[l];
    lnk_cfg_apply(l);
  end
  go_operational(all_links(), age, keep_mask);
  log_check(1'b1);
endtask

task test_xchg_cases();
  int age;
  int phase_adj;
  int value;
  // the flag cases share this binary
  if ($test$plusargs("xchg_flags")) begin
    test_xchg_flags();
    return;
  end
  if (ring_chip < 0) begin
    tb_error("test needs the ring testbench");
    return;
  end
  ring_bring_up(age);
  phase_adj = ttc_phase;
  xch_set_cfg(3);
  iso_write_pt_min(4);
  log_point("edge links alone");
  for (int l = 0; l < nl; l++) begin
    if (is_edge_link(l)) continue;
    cfg_mask[l] = 1'b1;
    lnk_cfg_apply(l);
  end
  force_edges_quiet();
  ring_meet();
  wait_xings(4);
  xch_clear_errors();
  log_check(1'b1);

  // ties across each end, and a veto of each end of each chip
  log_point("equal pt across each end");
  pair_case(0, 0, 1'b0, 0, 0, 9, 0, 9, 4);
  pair_case(1, 2, 1'b0, 1, 1, 6, 2, 6, 4);
  pair_case(1, 1, 1'b0, 0, 0, 13, 1, 2, 4);
  pair_case(0, 3, 1'b0, 0, 3, 11, 0, 4, 4);
  exp_used = 3;
  case_settle();
  check_frames("ties", 8);
  case_end();

  log_point("candidate on several entries");
  multi_case(0, 1, 0);
  multi_case(1, 1, 1);
  multi_case(0, 0, 2);
  multi_case(1, 0, 3);
  exp_used = 3;
  case_settle();
  check_frames("several entries", 8);
  case_end();

  // partners at or above ISO_PT_MIN 4 and one below it at boundary 2
  log_point("cross-chip isolation");
  pair_case(0, 0, 1'b1, 1, 1, 5, 1, 7, 4);
  pair_case(1, 1, 1'b1, 0, 0, 8, 0, 9, 4);
  pair_case(1, 2, 1'b1, 0, 3, 2, 3, 9, 4);
  pair_case(0, 3, 1'b1, 1, 0, 3, 0, 12, 4);
  exp_used = 3;
  case_settle();
  check_frames("isolation", 8);
  case_end();

  // partners on chip 1 that would win: at boundary 0 on a masked link, at boundary 3 on a
  // link whose frames are mostly damaged
  log_point("masked edge link and damaged frames on the neighbour");
  pair_case(0, 0, 1'b0, 0, 0, 5, 0, 10, 4);
  pair_case(0, 3, 1'b0, 1, 1, 5, 2, 10, 4);
  clear_expect();
  expect_at(0, 1, 0, 0, EXP_PRESENT);
  expect_at(1, 0, 0, 0, EXP_ABSENT);
  if (ring_chip == 1) begin
    lk_err_every[edge_link(0, 3)] = 11;
    mask_in_traffic(edge_link(0, 0), 1'b1);
  end
  case_settle();
  check_frames("masked and damaged", 10);
  if (ring_chip == 1) begin
    lk_err_every[edge_link(0, 3)] = 0;
    mask_in_traffic(edge_link(0, 0), 1'b0);
    clear_flags(all_links());
  end
  case_end();
  xch_expect_bad(1'b0, 1'b0, "after the clean cases");

  // bit errors on the board wires of every port, chip 0 drives all of them
  log_point("bit errors on the board");
  standing_pair();
  case_settle();
  if (ring_chip == 0) board_errors();
  ring_meet();
  wait_xings(3);
  xch_expect_bad(1'b1, 1'b1, "bit errors");
  xch_clear_errors();
  case_end();

  log_point("upper ends connected together");
  standing_pair();
  case_settle();
  clear_expect();
  if (ring_chip == 0) cable = CABLE_SAME;
  wait_xings(4);
  exp_used = 0;
  expect_at(0, 1, 0, 0, EXP_PRESENT);
  check_frames("upper ends together", 6);
  if (ring_chip == 0) cable = CABLE_RING;
  wait_xings(3);
  xch_expect_bad(1'b1, 1'b1, "upper ends together");
  xch_clear_errors();
  case_end();

  // one end without a neighbour, first with XCH_EN clear, then set
  for (int side = 0; side < 2; side++) begin
    log_point($sformatf("%s end of chip 0 without a neighbour", (side != 0) ? "upper" : "lower"));
    standing_pair();
    ring_meet();
    value = (ring_chip == 0) ? side : 1 - side;
    xch_set_cfg(3 & ~(1 << value));
    open_end[ring_chip][value] = 1'b1;
    case_settle();
    xch_clear_errors();
    clear_expect();
    exp_used = 3 & ~(1 << value);
    check_frames("end disabled", 6);
    xch_expect_bad(1'b0, 1'b0, "end disabled");
    xch_set_cfg(3);
    wait_xings(6);
    xch_expect_bad(value == 0, value == 1, "end enabled without a neighbour");
    open_end[ring_chip][value] = 1'b0;
    ring_meet();
    wait_xings(3);
    xch_clear_errors();
    case_end();
  end

  // XCH_CFG and table writes completing in every cycle, each changing the standing pair
  log_point("exchange writes in every cycle");
  standing_pair();
  case_settle();
  for (int k = 0; k < 11; k++) begin
    value = (ring_chip == 0) ? 1 : 2;
    xch_write_in_cycle(REG_XCH_CFG, value, k);
    xch_write_in_cycle(REG_XCH_CFG, 3, k);
    value = (ring_chip == 0) ? xch_ovl_shadow[8] : xch_ovl_shadow[0];
    xch_write_in_cycle(xch_addr(1'b0, (ring_chip == 0) ? 1 : 0, 0, 0), 0, k);
    xch_write_in_cycle(xch_addr(1'b0, (ring_chip == 0) ? 1 : 0, 0, 0), value, k);
  end
  ring_meet();
  wait_xings(3);
  xch_clear_errors();
  case_end();

  // the neighbour at another TRIG_AGE: its links leave the trigger, and its words carry
  // another BCID
  log_point("neighbour at another TRIG_AGE");
  standing_pair();
  case_settle();
  clear_expect();
  if (ring_chip == 1) write_in_traffic(REG_TRIG_AGE, age + 1);
  else wait_xings(5);
  wait_xings(2);
  exp_used = 0;
  expect_at(0, 1, 0, 0, EXP_PRESENT);
  check_frames("TRIG_AGE", 6);
  if (ring_chip == 1) write_in_traffic(REG_TRIG_AGE, age);
  else wait_xings(5);
  wait_xings(2);
  xch_expect_bad(1'b1, 1'b1, "TRIG_AGE");
  ring_meet();
  xch_clear_errors();
  case_end();

  // system reset of each chip in traffic, while the other runs on
  for (int chip = 1; chip >= 0; chip--) begin
    log_point($sformatf("system reset of chip %0d", chip));
    standing_pair();
    case_settle();
    clear_expect();
    if (ring_chip == chip) begin
      ring_restart(phase_adj, 0);
    end else begin
      wait_xings(4);
      exp_used = 0;
      expect_at(0, 1, 0, 0, EXP_PRESENT);
      check_frames("neighbour in reset", 3);
      clear_expect();
    end
    ring_meet();
    wait_xings(4);
    xch_clear_errors();
    exp_used = 3;
    expect_at(0, 1, 0, 0, EXP_ABSENT);
    expect_at(1, 0, 0, 0, EXP_PRESENT);
    check_frames("after the reset", 6);
    xch_expect_bad(1'b0, 1'b0, "after the reset");
    case_end();
  end

  // strobe of chip 1 one cycle late by PHASE_ADJ, then one cycle early by the BCR cycle
  for (int step = 0; step < 3; step++) begin
    log_point((step == 0) ? "strobe of chip 1 one cycle late" : (step == 1) ? "strobe of chip 1 one cycle early" :
                  "strobes aligned again");
    standing_pair();
    case_settle();
    if (ring_chip == 1) ring_restart((step == 0) ? phase_adj + 1 : phase_adj, (step == 0) ? 1 : (step == 1) ? -1 : 0);
    ring_meet();
    wait_xings(3);
    xch_clear_errors();
    clear_expect();
    if (step == 2 || (step == 0) == (ring_chip == 1)) begin
      exp_used = 3;
      expect_at(0, 1, 0, 0, EXP_ABSENT);
      expect_at(1, 0, 0, 0, EXP_PRESENT);
    end else begin
      exp_used = 0;
      expect_at(0, 1, 0, 0, EXP_PRESENT);
    end
    check_frames("strobe", 6);
    if (step == 2) xch_expect_bad(1'b0, 1'b0, "strobes aligned");
    else if ((step == 0) == (ring_chip == 1)) xch_expect_bad(1'b0, 1'b0, "neighbour strobe early");
    else xch_expect_bad(1'b1, 1'b1, "neighbour strobe late");
    ring_meet();
    xch_clear_errors();
    case_end();
  end

  log_check(1'b0);
  release_forces();
  xch_read_back();
  l1_drain(60);
  ring_meet();
endtask

// A configuration write that the model does not allow while frames are in flight: checking
// stops for the frames around it.
task write_in_traffic(input logic [15:0] addr, input int value);
  log_check(1'b0);
  wait_xings(3);
  reg_write(addr, 32'(value));
  if (addr == REG_TRIG_AGE) reg_trig_age = value;
  wait_xings(2);
  log_check(1'b1);
endtask

task mask_in_traffic(input int link, input bit mask);
  log_check(1'b0);
  wait_xings(3);
  cfg_mask[link] = mask;
  lnk_cfg_apply(link);
  wait_xings(2);
  log_check(1'b1);
endtask

// BOARD BIT ERRORS
// A group A bit inverted for the whole word, a group B bit likewise, and a group A bit
// inverted at the capture of edge 3 only, into every port. Windows are timed from the
// strobes of chip 0, which both chips share here.
task board_flip(input int chip, input int x, input int bit_index, input longint from_fs, input longint to_fs);
  wait_until_fs(from_fs);
  flip[chip][x][bit_index] = ~flip[chip][x][bit_index];
  wait_until_fs(to_fs);
  flip[chip][x][bit_index] = ~flip[chip][x][bit_index];
endtask

// Each case has a crossing of its own, three crossings from the last: a PT bit, a CRC bit,
// then a BCID bit at the capture of edge 3.
task board_errors();
  longint strobe;
  wait_cycle(0);
  strobe = sys_edge;
  for (int port = 0; port < 4; port++) begin
    for (int kind = 0; kind < 3; kind++) begin
      automatic int chip = port / 2;
      automatic int x = port % 2;
      automatic int offset = 11 * (3 * (3 * port + kind) + 2) + ((kind == 1) ? 2 : 1);
      automatic longint launch = strobe + longint'(offset);
      automatic longint restore = launch + longint'((kind == 2) ? 1 : 11);
      automatic int bit_index = (kind == 0) ? 4 * port + 2 : (kind == 1) ? XCH_CRC_LSB + 2 * port : XCH_BCID_LSB + port;
      fork
        board_flip(chip, x, bit_index, sys_edge_fs(launch) + BOARD_FS, sys_edge_fs(restore) + BOARD_FS);
      join_none
    end
  end
  wait_xings(3 * 12 + 4);
endtask

// NEIGHBOUR MODEL OF A CHIP ALONE
// Sends at each end the word of a neighbour with the same timing settings: PT and ISO fields
// drawn at random for the entries that the neighbour enables, the frame BCID of the crossing,
// MARK, END and the CRC, with the board timing. A kind per end spoils the word.
localparam int NBR_GOOD = 0;
localparam int NBR_OFF = 1;  // neighbour in reset, all zero
localparam int NBR_MARK = 2;
localparam int NBR_END = 3;
localparam int NBR_BCID = 4;
localparam int NBR_LATE = 5;  // strobe one cycle late
localparam int NBR_EARLY = 6;  // strobe one cycle early, still a good word
localparam int NBR_CRC = 7;
int nbr_kind[2];
bit nbr_ovl_en[2][8];  // the neighbour's own enables at the boundary facing ours
bit nbr_iso_en[2][8];
int nbr_words[8];  // words sent per kind
bit nbr_played;  // the neighbour marks some of its words PLAYED

function logic [7:0] xch_crc(logic [54:0] group);
  logic [55:0] bytes;
  logic [7:0] crc;
  bytes = {1'b0, group};
  crc = 8'h00;
  for (int i = 0; i < 7; i++) crc = crc8_byte(crc, bytes[8*i+:8]);
  return crc;
endfunction

function logic [62:0] nbr_word(int x, longint crossing, int bcid, int kind);
  logic [54:0] group;
  logic [7:0] crc;
  longint unsigned h;
  group = '0;
  if (kind == NBR_OFF) return '0;
  for (int i = 0; i < 8; i++) begin
    h = hash3(64'(crossing), 64'(16 * x + i), 64'h4E42);
    if (nbr_ovl_en[x][i] && h % 10 < 7) group[4*i+:4] = 4'(1 + (h >> 8) % 15);
    if (nbr_iso_en[x][i]) group[XCH_ISO_LSB+i] = h[20];
  end
  h = hash3(64'(crossing), 64'(x), 64'h4E43);
  group[XCH_BCID_LSB+:12] = 12'(bcid);
  if (kind == NBR_BCID) group[XCH_BCID_LSB+:12] = 12'(bcid) ^ 12'(1 + h % 4095);
  group[XCH_MARK] = kind != NBR_MARK;
  group[XCH_END] = (x == 0) != (kind == NBR_END);
  group[XCH_PLAYED] = nbr_played && h[24];
  crc = xch_crc(group);
  if (kind == NBR_CRC) crc = crc ^ (8'h01 << (h >> 16) % 8);
  return {crc, group};
endfunction

task nbr_drive(input int x, input longint launch, input logic [62:0] word);
  wait_until_fs(sys_edge_fs(launch) + BOARD_FS);
  if (x == 0) vif.xl_rx_data[54:0] = word[54:0];
  else vif.xu_rx_data[54:0] = word[54:0];
  wait_until_fs(sys_edge_fs(launch + 1) + BOARD_FS);
  if (x == 0) vif.xl_rx_data[62:55] = word[62:55];
  else vif.xu_rx_data[62:55] = word[62:55];
endtask

task nbr_run();
  longint first;
  longint crossing;
  int bcid;
  forever begin
    @(posedge vif.clk_sys);
    if (timing_start < 0) continue;
    first = timing_start + 1 + longint'(ttc_phase);
    if (sys_edge < first || grid_cycle(sys_edge) != 0) continue;
    crossing = (sys_edge - first) / CYC;
    bcid = pos_mod(int'((longint'(reg_bc_load) + crossing) % longint'(reg_orbit)) - reg_trig_age, reg_orbit);
    for (int x = 0; x < 2; x++) begin
      automatic int port = x;
      automatic int kind = nbr_kind[x];
      automatic longint launch = sys_edge + ((kind == NBR_LATE) ? 2 : (kind == NBR_EARLY) ? 0 : 1);
      automatic logic [62:0] word = nbr_word(x, crossing, bcid, kind);
      nbr_words[kind]++;
      fork
        nbr_drive(port, launch, word);
      join_none
    end
  end
endtask

// One cross-chip entry written a byte lane at a time: RoI alone, then EN
// alone, each read back.
task xch_strobe_check();
  logic [31:0] data;
  bit slverr;
  xch_write(1'b0, 0, 0, 0, xch_entry(5, 1'b1));
  reg_write_status(xch_addr(1'b0, 0, 0, 0), 32'h0000_00AA, 4'b0001, slverr);
  reg_read(xch_addr(1'b0, 0, 0, 0), data);
  if (slverr || data != 32'h0001_00AA) tb_error($sformatf("cross-chip entry after a RoI-lane write reads %08h", data));
  reg_write_status(xch_addr(1'b0, 0, 0, 0), 32'h0000_0033, 4'b0100, slverr);
  reg_read(xch_addr(1'b0, 0, 0, 0), data);
  if (slverr || data != 32'h0000_00AA) tb_error($sformatf("cross-chip entry after an EN-lane write reads %08h", data));
  xch_write(1'b0, 0, 0, 0, 0);
endtask

task nbr_tables();
  for (int x = 0; x < 2; x++) begin
    for (int i = 0; i < 8; i++) begin
      nbr_ovl_en[x][i] = tb_rand(4) != 0;
      nbr_iso_en[x][i] = tb_rand(2) == 0;
    end
    for (int k = 0; k < 4; k++) begin
      // both entries of a boundary on one RoI now and then, so that a candidate meets both
      if (tb_rand(3) == 0) begin
        xch_write(1'b0, x, k, 0, xch_entry(tb_rand(2), 1'b1));
        xch_write(1'b0, x, k, 1, xch_ovl_shadow[(4*x+k)*2]);
      end else begin
        xch_write(1'b0, x, k, 0, xch_entry(tb_rand(4), tb_rand(4) != 0));
        xch_write(1'b0, x, k, 1, xch_entry(tb_rand(4), tb_rand(4) != 0));
      end
      for (int e = 0; e < 2; e++) xch_write(1'b1, x, k, e, xch_entry(tb_rand(4), tb_rand(2) == 0));
    end
  end
endtask

task test_xchg_large(input int xings);
  int age;
  int kinds[7] = '{NBR_OFF, NBR_MARK, NBR_END, NBR_BCID, NBR_LATE, NBR_EARLY, NBR_CRC};
  // the flag cases share this binary
  if ($test$plusargs("xchg_flags")) begin
    test_xchg_flags_large();
    return;
  end
  random_phases(1'b0);
  tx_kept_edge.delete();
  tx_kept_words.delete();
  tx_keep = 1'b1;
  bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b0);
  check_first_frame();
  align_min_latency(age);
  local_tables();
  xch_strobe_check();
  nbr_tables();
  iso_write_pt_min(1 + tb_rand(5));
  for (int l = 0; l < nl; l++) lk_edge[l] = is_edge_link(l);
  cand_mode = MODE_EDGE;
  nbr_kind[0] = NBR_GOOD;
  nbr_kind[1] = NBR_GOOD;
  fork
    nbr_run();
  join_none
  xch_set_cfg(3);
  wait_xings(3);
  xch_clear_errors();

  log_point("good words at both ends");
  run_checked(xings);
  xch_expect_bad(1'b0, 1'b0, "good words");

  // every kind of bad word at each end, the other end good or bad of another kind
  log_point("bad words");
  log_check(1'b1);
  for (int i = 0; i < 7; i++) begin
    nbr_kind[0] = kinds[i];
    nbr_kind[1] = kinds[(i+3)%7];
    wait_xings(3);
    nbr_kind[0] = NBR_GOOD;
    nbr_kind[1] = NBR_GOOD;
    wait_xings(2);
  end
  xch_expect_bad(1'b1, 1'b1, "bad words");
  xch_clear_errors();

  log_point("ends disabled");
  for (int x = 0; x < 2; x++) begin
    nbr_kind[x] = NBR_OFF;
    xch_set_cfg(3 & ~(1 << x));
    wait_xings(4);
    xch_set_cfg(3);
    nbr_kind[x] = NBR_GOOD;
    wait_xings(2);
  end
  log_check(1'b0);
  wait_xings(3);
  xch_clear_errors();

  log_point("new tables");
  nbr_tables();
  wait_xings(2);
  run_checked(xings / 2);
  xch_expect_bad(1'b0, 1'b0, "good words after new tables");
  xch_read_back();
  l1_drain(60);
  $display("xchg: neighbour words sent good %0d off %0d mark %0d end %0d bcid %0d late %0d early %0d crc %0d",
           nbr_words[NBR_GOOD], nbr_words[NBR_OFF], nbr_words[NBR_MARK], nbr_words[NBR_END], nbr_words[NBR_BCID],
           nbr_words[NBR_LATE], nbr_words[NBR_EARLY], nbr_words[NBR_CRC]);
endtask

// EXCHANGE FLAGS AND IRQ
// Bad words at each end under each IRQ_MASK setting, XCH_CNT clears meeting a count, and accesses
// in the first cycle after a system reset. The model checks the counts, the flags and irq in every
// cycle. A point label "irq <cause> ..." names the cause of the bad words under it.
localparam int FLAG_MASKS[3] = '{32'h0800, 32'h1000, 0};

function string end_name(int x);
  return (x != 0) ? "upper" : "lower";
endfunction

// Each chip holds the input of its own end x at zero, so every crossing there is bad. An XCH_CNT
// write completing in cycle 4, 5 and 6 meets the count of cycle 4 in its completing, first access
// and setup cycle. The W1C in cycle 0 before leaves the flag to that count alone.
task xch_clear_meets_count(input int x);
  logic [31:0] count;
  logic [31:0] sticky;
  string cycles[3] = '{"completing", "first access", "setup"};
  for (int position = 0; position < 3; position++) begin
    xch_write_in_cycle(REG_STICKY, 32'hC, 0);
    xch_write_in_cycle(REG_XCH_CNT, 0, 4 + position);
    reg_read(REG_XCH_CNT, count);
    reg_read(REG_STICKY, sticky);
    $display("xchg: XCH_CNT clear with a count at the %s end in its %s cycle: XCH_CNT %08h STICKY %08h",
             end_name(x), cycles[position], count, sticky);
  end
endtask

task flip_one_word(input int chip, input int x);
  longint strobe;
  wait_cycle(0);
  strobe = sys_edge;
  board_flip(chip, x, 2, sys_edge_fs(strobe + 1) + BOARD_FS, sys_edge_fs(strobe + 12) + BOARD_FS);
endtask

task ring_flags_clear();
  wait_xings(3);
  ring_meet();
  xch_clear_in_turn();
  ring_meet();
endtask

task test_xchg_flags();
  int age;
  int phase_adj;
  int first_access[6] = '{FIRST_CFG_WRITE, FIRST_CNT_READ, FIRST_OVL_WRITE, FIRST_ISO_WRITE, FIRST_CNT_WRITE,
                          FIRST_CFG_READ};
  if (ring_chip < 0) begin
    tb_error("test needs the ring testbench");
    return;
  end
  test_name = "xchg_flags";
  fork
    xch_irq_monitor();
  join_none
  ring_bring_up(age);
  phase_adj = ttc_phase;
  xch_set_cfg(3);
  ring_meet();
  wait_xings(4);
  xch_clear_errors();
  log_check(1'b1);

  for (int m = 0; m < 3; m++) begin
    xch_set_irq_mask(FLAG_MASKS[m]);
    ring_meet();

    // one word with a PT bit inverted on the board, into each port in turn
    for (int port = 0; port < 4; port++) begin
      log_point($sformatf("irq flip into the %s end of chip %0d, IRQ_MASK %04h", end_name(port % 2), port / 2,
                          FLAG_MASKS[m]));
      if (ring_chip == 0) flip_one_word(port / 2, port % 2);
      ring_meet();
      ring_flags_clear();
    end

    // XCH_EN of one end cleared for three crossings, so the facing end of the other chip
    // receives zero words
    for (int chip = 0; chip < 2; chip++) begin
      for (int x = 0; x < 2; x++) begin
        log_point($sformatf("irq disabled at the %s end of chip %0d, IRQ_MASK %04h", end_name(x), chip,
                            FLAG_MASKS[m]));
        if (ring_chip == chip) begin
          xch_set_cfg(3 & ~(1 << x));
          wait_xings(3);
          xch_set_cfg(3);
        end
        ring_meet();
        ring_flags_clear();
      end
    end

    // system reset of one chip with an access in its first cycle after the release, while the
    // other chip sees bad words at both ends
    for (int chip = 0; chip < 2; chip++) begin
      log_point($sformatf("irq reset of chip %0d, IRQ_MASK %04h", chip, FLAG_MASKS[m]));
      if (ring_chip == chip) ring_restart(phase_adj, 0, first_access[2*m+chip]);
      ring_meet();
      ring_flags_clear();
    end
  end

  xch_set_irq_mask(32'h1800);
  for (int x = 0; x < 2; x++) begin
    log_point($sformatf("XCH_CNT clears meeting counts at the %s end", end_name(x)));
    open_end[ring_chip][x] = 1'b1;
    ring_meet();
    wait_xings(2);
    xch_clear_meets_count(x);
    open_end[ring_chip][x] = 1'b0;
    ring_meet();
    ring_flags_clear();
  end
  xch_expect_bad(1'b0, 1'b0, "after the flag cases");
  log_check(1'b0);
  xch_read_back();
  ring_meet();
endtask

task large_flags_clear();
  wait_xings(3);
  xch_clear_in_turn();
endtask

// The neighbour model sends the same zero word for a neighbour in reset and for one with
// XCH_EN clear, so one case stands for both.
task test_xchg_flags_large();
  int age;
  test_name = "xchg_flags_large";
  fork
    xch_irq_monitor();
  join_none
  random_phases(1'b0);
  bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b0);
  align_min_latency(age);
  nbr_kind[0] = NBR_GOOD;
  nbr_kind[1] = NBR_GOOD;
  fork
    nbr_run();
  join_none
  xch_set_cfg(3);
  wait_xings(3);
  xch_clear_errors();
  log_check(1'b1);

  for (int m = 0; m < 3; m++) begin
    xch_set_irq_mask(FLAG_MASKS[m]);
    for (int x = 0; x < 2; x++) begin
      log_point($sformatf("irq reset of the neighbour at the %s end, IRQ_MASK %04h", end_name(x), FLAG_MASKS[m]));
      nbr_kind[x] = NBR_OFF;
      wait_xings(3);
      nbr_kind[x] = NBR_GOOD;
      large_flags_clear();
      log_point($sformatf("irq flip of a CRC bit at the %s end, IRQ_MASK %04h", end_name(x), FLAG_MASKS[m]));
      nbr_kind[x] = NBR_CRC;
      wait_xings(1);
      nbr_kind[x] = NBR_GOOD;
      large_flags_clear();
    end
  end

  xch_set_irq_mask(32'h1800);
  for (int x = 0; x < 2; x++) begin
    log_point($sformatf("XCH_CNT clears meeting counts at the %s end", end_name(x)));
    nbr_kind[x] = NBR_OFF;
    wait_xings(2);
    xch_clear_meets_count(x);
    nbr_kind[x] = NBR_GOOD;
    large_flags_clear();
  end
  xch_expect_bad(1'b0, 1'b0, "after the flag cases");
  log_check(1'b0);
  xch_read_back();
  $display("xchg: neighbour words sent good %0d off %0d crc %0d", nbr_words[NBR_GOOD], nbr_words[NBR_OFF],
           nbr_words[NBR_CRC]);
endtask
