// RATE COUNTER REGISTERS
localparam logic [15:0] REG_RATE_CFG = 16'h6000;
localparam logic [15:0] REG_RATE_CMD = 16'h6004;
localparam logic [15:0] REG_RATE_STATUS = 16'h6008;
localparam logic [15:0] REG_RATE_XINGS = 16'h600C;
localparam logic [15:0] REG_RATE_STICKY = 16'h6010;
localparam logic [15:0] RATE_CNT_BASE = 16'h6400;
localparam logic [31:0] RATE_CFG_RESET = 32'h0001_0000;
localparam logic [31:0] RATE_IRQ_BITS = 32'h6000;  // READY 13, SKIPPED 14
localparam int RATE_ORBIT = 24;  // short orbit, so that several intervals fit a run
localparam int RATE_MEET_ORBIT = 16;  // the shortest ORBIT_LEN, for the write sweep

int rate_cnt_reads;  // counter reads with exactly two wait states
int rate_reg_reads;  // register reads of the region with one wait state
logic [31:0] rate_cfg_shadow = RATE_CFG_RESET;

function int rate_counters();
  return 2 * nl + 51;
endfunction

function logic [31:0] rate_cfg_value(bit en, bit hold, int link, int orbits);
  return {16'(orbits), 1'b0, 7'(link), 6'h0, hold, en};
endfunction

// TRANSFERS
// Transfers start at an edge, so the edges between the call and the return count the setup
// cycle, the wait states and the completing cycle.
task rate_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                 output logic [31:0] rdata, output bit slverr);
  longint start;
  int waits;
  int want;
  @(posedge vif.clk_sys);
  start = sys_edge;
  apb_xfer(write, addr, wdata, 4'hF, rdata, slverr);
  waits = int'(sys_edge - start) - 2;
  want = (!write && addr >= RATE_CNT_BASE) ? 2 : 1;
  if (waits != want)
    tb_error($sformatf("%s %04h took %0d wait states, expected %0d", write ? "write" : "read", addr, waits, want));
  else if (!write && addr >= RATE_CNT_BASE) rate_cnt_reads++;
  else if (!write) rate_reg_reads++;
endtask

task rate_read(input logic [15:0] addr, output logic [31:0] data);
  bit slverr;
  rate_access(1'b0, addr, 32'h0, data, slverr);
  if (slverr) tb_error($sformatf("read %04h has PSLVERR", addr));
endtask

task rate_write(input logic [15:0] addr, input logic [31:0] data);
  logic [31:0] rdata;
  bit slverr;
  rate_access(1'b1, addr, data, rdata, slverr);
  if (slverr) tb_error($sformatf("write %04h = %08h refused", addr, data));
endtask

task rate_set(input bit en, input bit hold, input int link, input int orbits);
  rate_cfg_shadow = rate_cfg_value(en, hold, link, orbits);
  rate_write(REG_RATE_CFG, rate_cfg_shadow);
endtask

task rate_set_hold(input bit hold);
  rate_cfg_shadow[1] = hold;
  rate_write(REG_RATE_CFG, rate_cfg_shadow);
endtask

task rate_snap();
  rate_write(REG_RATE_CMD, 32'h1);
endtask

// Waits for READY and clears it. The model checks every value read.
task rate_wait_ready(input int xings_limit);
  logic [31:0] data;
  longint limit;
  limit = sys_edge + longint'(xings_limit * CYC);
  while (sys_edge < limit) begin
    rate_read(REG_RATE_STICKY, data);
    if (data[0]) begin
      rate_write(REG_RATE_STICKY, 32'h1);
      return;
    end
    wait_xings(1);
  end
  tb_error($sformatf("RATE_STICKY.READY not set within %0d crossings", xings_limit));
endtask

// RATE_STATUS, every counter, RATE_XINGS, the flags and RATE_STATUS again.
task rate_read_all(output logic [15:0] seq_before, output logic [15:0] seq_after);
  logic [31:0] data;
  rate_read(REG_RATE_STATUS, data);
  seq_before = data[15:0];
  for (int i = 0; i < rate_counters(); i++) rate_read(RATE_CNT_BASE + 16'(4 * i), data);
  rate_read(REG_RATE_XINGS, data);
  rate_read(REG_RATE_STICKY, data);
  rate_read(REG_IRQ_STATUS, data);
  rate_read(REG_RATE_STATUS, data);
  seq_after = data[15:0];
endtask

// A whole snapshot with HOLD set, so that no publish meets the reads, then HOLD cleared.
task rate_read_held();
  logic [15:0] seq_first;
  logic [15:0] seq_last;
  rate_set_hold(1'b1);
  rate_read_all(seq_first, seq_last);
  if (seq_first != seq_last) tb_error($sformatf("SEQ moved from %0d to %0d with HOLD set", seq_first, seq_last));
  rate_set_hold(1'b0);
endtask

// The counters beyond the build and the unlisted addresses of the region, and writes there.
task rate_read_edges();
  logic [31:0] data;
  rate_read(RATE_CNT_BASE + 16'(4 * rate_counters()), data);
  rate_read(16'h6FFC, data);
  rate_read(16'h6014, data);
  rate_read(16'h63FC, data);
  rate_read(REG_RATE_CMD, data);
  rate_write(RATE_CNT_BASE, 32'hFFFF_FFFF);
  rate_write(REG_RATE_STATUS, 32'hFFFF_FFFF);
  rate_write(REG_RATE_XINGS, 32'hFFFF_FFFF);
  rate_write(16'h6020, 32'hFFFF_FFFF);
  rate_read(RATE_CNT_BASE, data);
  rate_read(REG_RATE_CFG, data);
endtask

// BOUNDARIES
// Cycle-0 edge of a crossing on the grid of the timing unit.
function longint rate_crossing_edge(longint crossing);
  return timing_start + 1 + longint'(ttc_phase) + crossing * CYC;
endfunction

// Cycle-0 edge of the next crossing whose bunch counter equals BC_LOAD, at least min_cycles ahead.
// A TIM_STATUS read shows the bunch counter of the cycle before its log edge.
task rate_next_boundary(input longint min_cycles, output longint at_edge);
  next_crossing_at_bc(reg_bc_load, min_cycles, at_edge);
endtask

// Cycle-0 edge of the next crossing whose bunch counter equals bc, at least min_cycles ahead.
task next_crossing_at_bc(input int bc, input longint min_cycles, output longint at_edge);
  logic [31:0] data;
  longint crossing;
  int distance;
  reg_read(REG_TIM_STATUS, data);

  // grid_crossing counts from 1100 crossings before the grid origin, to keep its division off
  // negative cycles
  crossing = grid_crossing(sys_edge - 2) - 1100;
  distance = pos_mod(bc - int'(data[27:16]), orbit_len);
  at_edge = rate_crossing_edge(crossing + longint'(distance));
  while (at_edge < sys_edge + min_cycles) at_edge += longint'(orbit_len) * CYC;
endtask

// A register write whose completing cycle starts at at_edge.
task rate_write_at(input logic [15:0] addr, input logic [31:0] value, input longint at_edge);
  logic [31:0] rdata;
  bit slverr;
  if (sys_edge > at_edge - 3) tb_error($sformatf("write %04h placed too late for edge %0d", addr, at_edge));
  while (sys_edge < at_edge - 3) @(posedge vif.clk_sys);
  rate_access(1'b1, addr, value, rdata, slverr);
  if (slverr) tb_error($sformatf("write %04h = %08h refused", addr, value));
  if (sys_edge - 1 != at_edge)
    tb_error($sformatf("write %04h completed in the cycle of edge %0d, not %0d", addr, sys_edge - 1, at_edge));
endtask

// Edge of the publish after an ending boundary: the end of cycle 8 of the 11th crossing (large) or
// of cycle 7 of the 4th (small).
function longint rate_publish_offset();
  return (nl > 24) ? longint'(11 * CYC + 9) : longint'(4 * CYC + 8);
endfunction

// Status reads in the cycles on both sides of each edge at which ACTIVE, DRAIN, SNAP_PEND, SEQ and
// READY change. One APB master cannot read in two consecutive cycles, so each boundary carries one
// side of an edge. The model checks every value.
task rate_status_edges();
  longint boundary;
  longint publish;
  int link;
  link = tb_rand(nl);
  log_point("rate status at its edges");
  rate_set(1'b1, 1'b0, link, 1);
  rate_wait_ready(4 * RATE_ORBIT);
  for (int step = 0; step < 4; step++) begin
    rate_next_boundary(4 * CYC, boundary);
    publish = boundary + rate_publish_offset();
    while (sys_edge < boundary - 3 * CYC) @(posedge vif.clk_sys);
    rate_write(REG_RATE_STICKY, 32'h1);
    if (step == 0) rate_write(REG_RATE_CMD, 32'h1);
    case (step)
      0: begin
        reg_read_at(REG_RATE_STATUS, boundary);
        reg_read_at(REG_RATE_STICKY, publish - 1);
      end
      1: begin
        reg_read_at(REG_RATE_STATUS, boundary + 1);
        reg_read_at(REG_RATE_STATUS, publish - 1);
      end
      2: reg_read_at(REG_RATE_STATUS, publish);
      default: reg_read_at(REG_RATE_STICKY, publish);
    endcase
  end

  // ACTIVE at a drop and at the start after the enable
  for (int step = 0; step < 2; step++) begin
    rate_next_boundary(4 * CYC, boundary);
    boundary += 3 * CYC;
    rate_write_at(REG_RATE_CFG, rate_cfg_value(1'b0, 1'b0, link, 1), boundary - 4);
    reg_read_at(REG_RATE_STATUS, boundary + longint'(step));
    rate_write(REG_RATE_CFG, rate_cfg_value(1'b1, 1'b0, link, 1));
    rate_next_boundary(4 * CYC, boundary);
    reg_read_at(REG_RATE_STATUS, boundary + longint'(step));
  end
  rate_cfg_shadow = rate_cfg_value(1'b1, 1'b0, link, 1);
  rate_wait_ready(4 * RATE_ORBIT);
endtask

// SETUP
// Calibrated links, overlap and isolation entries on every boundary, dense candidates, and the
// rate flags alone in IRQ_MASK. Overlap and link configuration writes are not checked in
// traffic, so a test makes its own before rate_start, from which the model checks every crossing.
task rate_setup(input int orbit);
  int age;
  random_phases(1'b0);
  bring_up(orbit, tb_rand(4), tb_rand(11), 0, 1'b0);
  align_min_latency(age);
  iso_dense_tables();
  iso_write_pt_min(1 + tb_rand(6));
  cand_mode = MODE_ISO;
  reg_write(REG_IRQ_MASK, RATE_IRQ_BITS);
  fork
    xch_irq_monitor();
  join_none
endtask

task rate_start();
  wait_xings(2);
  log_check(1'b1);
endtask

task rate_finish();
  rate_read_edges();
  l1_drain(40);
  log_check(1'b0);
  wait_xings(3);
  $display("rate: %0d counter reads with two wait states, %0d register reads with one", rate_cnt_reads,
           rate_reg_reads);
  if (rate_cnt_reads == 0) tb_error("no counter read was timed");
endtask

// INTERVALS OF ONE AND TWO ORBITS
task test_rate();
  logic [15:0] seq_first;
  logic [15:0] seq_last;
  int keep;
  rate_setup(RATE_ORBIT);
  rate_start();
  for (int round = 0; round < 2; round++) begin
    log_point($sformatf("rate intervals of %0d orbits", round + 1));
    rate_set(1'b1, 1'b0, tb_rand(nl), round + 1);
    rate_wait_ready(4 * RATE_ORBIT);
    rate_wait_ready(4 * RATE_ORBIT);
    rate_read_held();
    rate_wait_ready(8 * RATE_ORBIT);
    rate_read_held();
  end

  // reads without HOLD run across publishes
  log_point("rate reads across a publish");
  rate_set(1'b1, 1'b0, tb_rand(nl), 1);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read_all(seq_first, seq_last);
  rate_read_all(seq_first, seq_last);

  // One overlap entry left, so that crossings with exactly one removal come often also in the
  // large build. The table is written with the check off, and the interval that holds those
  // crossings is compared by XINGS alone.
  log_point("rate with one overlap entry");
  log_check(1'b0);
  wait_xings(3);
  keep = tb_rand(num_bounds());
  for (int b = 0; b < num_bounds(); b++) begin
    if (b != keep && ovl_shadow[2*b] != 0) begin
      ovl_shadow[2*b] = 0;
      reg_write(OVL_BASE + 16'(8 * b), 32'h0);
    end
  end
  wait_xings(2);
  log_check(1'b1);

  // The first READY after the clear can come from a drain under way, and the second from the
  // interval in which the check came on.
  rate_write(REG_RATE_STICKY, 32'h1);
  for (int n = 0; n < 3; n++) rate_wait_ready(4 * RATE_ORBIT);
  rate_read_held();

  rate_status_edges();

  // a LINK beyond the build is refused
  reg_write_refused(REG_RATE_CFG, rate_cfg_value(1'b1, 1'b0, nl, 1));
  reg_write_refused(REG_RATE_CFG, rate_cfg_value(1'b1, 1'b0, 127, 1));
  rate_finish();
endtask

// RING OF TWO: exchange used at both ends and cross-chip vetoes among the removals
task test_rate_ring();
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
  reg_write(REG_IRQ_MASK, RATE_IRQ_BITS);
  fork
    xch_irq_monitor();
  join_none
  log_check(1'b1);
  for (int round = 0; round < 2; round++) begin
    log_point($sformatf("rate on the ring, %0d orbits", round + 1));
    rate_set(1'b1, 1'b0, edge_link(round, 2 * round), round + 1);
    rate_wait_ready(4 * orbit_len);
    rate_wait_ready(4 * orbit_len);
    rate_read_held();
    rate_wait_ready(4 * orbit_len);
    rate_read_held();
  end
  ring_meet();
  rate_finish();
  ring_meet();
endtask

// WRITES IN EVERY CYCLE AROUND A BOUNDARY
// Each write completes at an offset of -10 to 10 cycles from cycle 0 of a boundary. The model
// decides from the completing cycle which boundary sees it, and the RATE_XINGS, SEQ and PT
// counters read one orbit later show which one did.
task rate_meet_probe();
  logic [31:0] data;
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read(REG_RATE_STATUS, data);
  rate_read(REG_RATE_XINGS, data);
  for (int p = 0; p < 15; p++) rate_read(RATE_CNT_BASE + 16'(4 * (2 * nl + 30 + p)), data);
  rate_read(REG_RATE_STATUS, data);
endtask

// Picks a boundary at least four crossings ahead and clears READY three crossings before it. Every
// earlier drain has ended by then, so the next READY comes from this boundary or a later one.
task rate_meet_boundary(output longint boundary);
  rate_next_boundary(4 * CYC, boundary);
  while (sys_edge < boundary - 3 * CYC) @(posedge vif.clk_sys);
  rate_write(REG_RATE_STICKY, 32'h1);
endtask

task test_rate_meet();
  longint boundary;
  int link;
  rate_setup(RATE_MEET_ORBIT);
  rate_start();
  rate_set(1'b1, 1'b0, 0, 1);
  rate_wait_ready(4 * RATE_ORBIT);
  for (int offset = -10; offset <= 10; offset++) begin
    log_point($sformatf("rate writes at offset %0d", offset));

    // ORBITS 2 for one interval
    rate_meet_boundary(boundary);
    rate_cfg_shadow[31:16] = 16'd2;
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset));
    rate_cfg_shadow[31:16] = 16'd1;
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset) + CYC + 4);
    rate_meet_probe();
    rate_meet_probe();

    // LINK
    rate_meet_boundary(boundary);
    link = (int'(rate_cfg_shadow[14:8]) + 1 + tb_rand(nl - 1)) % nl;
    rate_cfg_shadow[14:8] = 7'(link);
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset));
    rate_meet_probe();

    // HOLD for one crossing
    rate_meet_boundary(boundary);
    rate_cfg_shadow[1] = 1'b1;
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset));
    rate_cfg_shadow[1] = 1'b0;
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset) + CYC + 4);
    rate_meet_probe();

    // EN clear for one crossing
    rate_meet_boundary(boundary);
    rate_cfg_shadow[0] = 1'b0;
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset));
    rate_cfg_shadow[0] = 1'b1;
    rate_write_at(REG_RATE_CFG, rate_cfg_shadow, boundary + longint'(offset) + CYC + 4);
    rate_meet_probe();

    // SNAP with a two-orbit interval
    rate_set(1'b1, 1'b0, link, 2);
    rate_meet_boundary(boundary);
    rate_write_at(REG_RATE_CMD, 32'h1, boundary + longint'(offset));
    rate_meet_probe();
    rate_set(1'b1, 1'b0, link, 1);
    rate_meet_probe();
  end
  rate_finish();
endtask

// SOFTWARE SNAPSHOTS
task test_rate_snap();
  longint boundary;
  logic [31:0] data;
  int link;
  logic [15:0] seq_first;
  logic [15:0] seq_last;
  rate_setup(RATE_ORBIT);
  rate_start();

  log_point("rate SNAP while disabled");
  rate_snap();
  rate_set(1'b1, 1'b0, tb_rand(nl), 0);
  wait_xings(3 * RATE_ORBIT);

  // ORBITS 0: no interval ends without SNAP, so the reads need no HOLD
  log_point("rate SNAP with ORBITS 0");
  rate_snap();
  rate_wait_ready(3 * RATE_ORBIT);
  wait_xings(RATE_ORBIT);
  rate_read_all(seq_first, seq_last);
  if (seq_first != seq_last) tb_error("SEQ moved with ORBITS 0 and no SNAP");

  log_point("rate two SNAP writes in consecutive crossings");
  rate_next_boundary(10 * CYC, boundary);
  rate_write_at(REG_RATE_CMD, 32'h1, boundary - 5 * CYC + 2);
  rate_write_at(REG_RATE_CMD, 32'h1, boundary - 4 * CYC + 2);
  rate_wait_ready(3 * RATE_ORBIT);
  rate_read_all(seq_first, seq_last);

  log_point("rate SNAP on both sides of a boundary");
  rate_next_boundary(3 * CYC, boundary);
  rate_write_at(REG_RATE_CMD, 32'h1, boundary - CYC + 5);
  rate_write_at(REG_RATE_CMD, 32'h1, boundary + 5);
  rate_wait_ready(3 * RATE_ORBIT);
  rate_wait_ready(3 * RATE_ORBIT);
  rate_read_all(seq_first, seq_last);

  log_point("rate SNAP ends a long interval early");
  rate_set(1'b1, 1'b0, tb_rand(nl), 3);
  rate_snap();
  rate_wait_ready(3 * RATE_ORBIT);
  wait_xings(RATE_ORBIT + 3);
  rate_snap();
  rate_wait_ready(3 * RATE_ORBIT);
  rate_read_held();

  // the pending SNAP outlives the boundaries that HOLD keeps
  log_point("rate SNAP with HOLD set");
  rate_set_hold(1'b1);
  rate_snap();
  wait_xings(4 * RATE_ORBIT);
  rate_read(REG_RATE_STICKY, data);
  if (data[0]) tb_error("RATE_STICKY.READY set with HOLD set");
  rate_set_hold(1'b0);
  rate_wait_ready(2 * RATE_ORBIT);
  rate_read_held();

  // A disable clears the pending SNAP, so the interval after the enable must run all four orbits
  log_point("rate SNAP cleared by a disable");
  link = tb_rand(nl);
  rate_set(1'b1, 1'b0, link, 4);
  rate_next_boundary(3 * CYC, boundary);
  rate_write_at(REG_RATE_CMD, 32'h1, boundary + 5);
  rate_write_at(REG_RATE_CFG, rate_cfg_value(1'b0, 1'b0, link, 4), boundary + CYC + 5);
  rate_write_at(REG_RATE_CFG, rate_cfg_value(1'b1, 1'b0, link, 4), boundary + 2 * CYC + 5);
  rate_read(REG_RATE_STATUS, data);
  while (sys_edge < boundary + 8 * CYC) @(posedge vif.clk_sys);
  rate_write(REG_RATE_STICKY, 32'h1);
  rate_wait_ready(6 * RATE_ORBIT);
  rate_read_held();
  rate_finish();
endtask

// BUNCH COUNTER RESETS
// A BCR in the boundary crossing loads BC_LOAD again one crossing after the bunch counter reached
// it, so two boundaries come a crossing apart. Frames then carry BCIDs one off the bunch counter
// until the next BCR, so AUTO is cleared to keep the links from realigning, and the frame check is
// off for that orbit, whose interval the model then checks by XINGS alone.
function longint rate_next_bcr_edge();
  longint at_edge;
  at_edge = sys_edge + 1;
  while (!(((at_edge - longint'(ttc_shift)) % CYC == 10 - longint'(ttc_phase)) &&
           (((at_edge - longint'(ttc_shift)) / CYC) % longint'(orbit_len) == longint'(orbit_len) - 1)))
    at_edge++;
  return at_edge;
endfunction

// The regular BCR is dropped unless keep_regular is set, which gives two BCRs in consecutive
// crossings.
task rate_late_bcr(input longint delay, input bit keep_regular);
  longint regular;
  regular = rate_next_bcr_edge();
  log_check(1'b0);
  ttc_force_bcr = regular + delay;
  if (!keep_regular) begin
    while (sys_edge < regular - 2) @(posedge vif.clk_sys);
    ttc_bcr_enable = 1'b0;
    while (sys_edge < regular + 2) @(posedge vif.clk_sys);
    ttc_bcr_enable = 1'b1;
  end
  while (sys_edge < regular + (longint'(orbit_len) + 3) * CYC) @(posedge vif.clk_sys);
  log_check(1'b1);
endtask

// Cycles from the regular BCR to one three cycles out of phase in the next crossing.
function longint rate_out_of_phase_delay();
  return (10 - ttc_phase + 3 <= 10) ? CYC + 3 : CYC - 3;
endfunction

task test_rate_bcr();
  longint boundary;
  logic [31:0] data;
  rate_setup(RATE_ORBIT);
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = 1'b0;
    lnk_cfg_apply(l);
  end
  rate_start();
  rate_set(1'b1, 1'b0, tb_rand(nl), 1);
  rate_wait_ready(4 * RATE_ORBIT);

  log_point("rate extra BCR one crossing late");
  rate_late_bcr(CYC, 1'b1);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read(REG_RATE_STICKY, data);
  if (!data[1]) tb_error("RATE_STICKY.SKIPPED clear after an extra BCR");
  rate_read_held();
  rate_write(REG_RATE_STICKY, 32'h2);

  log_point("rate BCR out of phase in the boundary crossing");
  rate_late_bcr(rate_out_of_phase_delay(), 1'b0);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read(REG_RATE_STICKY, data);
  if (!data[1]) tb_error("RATE_STICKY.SKIPPED clear after a BCR out of phase");
  rate_read_held();
  rate_write(REG_RATE_STICKY, 32'h2);

  log_point("rate BCR missing for two orbits");
  wait_xings(5);
  ttc_bcr_enable = 1'b0;
  rate_wait_ready(4 * RATE_ORBIT);
  rate_wait_ready(4 * RATE_ORBIT);
  ttc_bcr_enable = 1'b1;
  rate_read_held();

  // BC_LOAD moved by one for one crossing gives two boundaries a crossing apart without a BCR
  log_point("rate BC_LOAD moved across a boundary");
  rate_next_boundary(3 * CYC, boundary);
  rate_write_at(REG_BC_LOAD, 32'(reg_bc_load + 1), boundary + 4);
  rate_write_at(REG_BC_LOAD, 32'(reg_bc_load), boundary + CYC + 4);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read(REG_RATE_STICKY, data);
  if (!data[1]) tb_error("RATE_STICKY.SKIPPED clear after boundaries a crossing apart");
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read_held();
  rate_write(REG_RATE_STICKY, 32'h3);
  rate_finish();
endtask

// IDLE LINKS BESIDE ENABLED ENTRIES
// Every slot of an idle link is empty with RoI 0, so an entry with RoI 0 on its side matches
// all of them, and none may count as removed.
task test_rate_idle();
  int boundary;
  int idle_a;
  int idle_b;
  rate_setup(RATE_ORBIT);
  for (int n = 0; n < 4; n++) begin
    boundary = (n % 2 == 0) ? tb_rand(num_barrel) : num_barrel + tb_rand(2 * num_endcap);
    idle_a = bound_link(boundary, 0);
    idle_b = bound_link(boundary, 1);
    if (n < 2) begin
      for (int s = 0; s < link_slots(idle_b); s++) force_cand(idle_b, s, 0, 0);
      ovl_shadow[2*boundary] = iso_entry(tb_rand(8), 0, 1);
      ovl_shadow[2*boundary+1] = iso_entry(0, 0, 1);
    end else begin
      for (int s = 0; s < link_slots(idle_a); s++) force_cand(idle_a, s, 0, 0);
      for (int s = 0; s < link_slots(idle_b); s++) force_cand(idle_b, s, 0, 0);
      ovl_shadow[2*boundary] = iso_entry(0, 0, 1);
      ovl_shadow[2*boundary+1] = iso_entry(0, tb_rand(8), 1);
    end
    reg_write(OVL_BASE + 16'(8 * boundary), 32'(ovl_shadow[2*boundary]));
    reg_write(OVL_BASE + 16'(8 * boundary + 4), 32'(ovl_shadow[2*boundary+1]));
  end
  rate_start();
  log_point("rate idle links beside enabled entries");
  rate_set(1'b1, 1'b0, tb_rand(nl), 1);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read_held();
  rate_set(1'b1, 1'b0, tb_rand(nl), 2);
  rate_wait_ready(6 * RATE_ORBIT);
  rate_read_held();
  rate_finish();
endtask

// SYSTEM RESET IN AN INTERVAL
// Each access has its setup phase in the first cycle after the release, where it takes the wait
// states of normal operation.
task rate_reset_access(input bit write, input logic [15:0] addr, input logic [31:0] value);
  logic [31:0] data;
  longint setup;
  int want;
  bit slverr;
  @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 4);
  sys_reset_assert();
  wait_xings(3);
  sys_reset_release();
  setup = sys_edge;
  apb_xfer(write, addr, value, 4'hF, data, slverr);
  want = (!write && addr >= RATE_CNT_BASE) ? 2 : 1;
  if (sys_edge - setup - 2 != longint'(want))
    tb_error($sformatf("%s %04h in the first cycle after the release took %0d wait states, expected %0d",
                       write ? "write" : "read", addr, sys_edge - setup - 2, want));
  if (slverr) tb_error($sformatf("access to %04h after the release has PSLVERR", addr));
endtask

task test_rate_reset();
  logic [15:0] seq_first;
  logic [15:0] seq_last;
  logic [31:0] data;
  rate_setup(RATE_ORBIT);
  rate_start();
  rate_set(1'b1, 1'b0, tb_rand(nl), 1);
  rate_wait_ready(4 * RATE_ORBIT);
  wait_xings(RATE_ORBIT / 2);
  log_check(1'b0);

  // No BCR comes until the timing settings are written again, so the timing unit restarts on
  // the grid of the link senders.
  log_point("rate system reset in an interval");
  l1_save_setup();
  ttc_enable = 1'b0;
  rate_reset_access(1'b0, REG_RATE_CFG, 32'h0);
  rate_reset_access(1'b0, REG_RATE_STATUS, 32'h0);
  rate_reset_access(1'b0, REG_RATE_XINGS, 32'h0);
  rate_reset_access(1'b0, REG_RATE_STICKY, 32'h0);
  rate_reset_access(1'b0, REG_RATE_CMD, 32'h0);
  rate_reset_access(1'b0, RATE_CNT_BASE, 32'h0);
  rate_reset_access(1'b0, RATE_CNT_BASE + 16'(4 * (rate_counters() - 1)), 32'h0);
  rate_reset_access(1'b1, REG_RATE_STICKY, 32'h3);
  rate_reset_access(1'b1, REG_RATE_CMD, 32'h1);
  rate_reset_access(1'b1, REG_RATE_CFG, rate_cfg_value(1'b1, 1'b0, 1, 1));
  rate_read(REG_RATE_CFG, data);
  rate_set(1'b0, 1'b0, 1, 1);

  // counting from the first boundary after the restart, SEQ from 1
  log_point("rate after the system reset");
  reg_write(REG_TIM_CFG, 32'(l1_saved_phase));
  ttc_enable = 1'b1;
  l1_restart_timing();
  l1_restore_links();
  reg_write(REG_IRQ_MASK, RATE_IRQ_BITS);
  log_check(1'b1);
  rate_set(1'b1, 1'b0, tb_rand(nl), 1);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_wait_ready(4 * RATE_ORBIT);
  rate_read_held();
  rate_read_all(seq_first, seq_last);
  rate_finish();
endtask

// ACCUMULATOR WORST CASE
// Every slot of every link holds a valid candidate in every crossing, with no entry enabled.
task test_rate_full();
  rate_setup(RATE_ORBIT);
  for (int b = 0; b < num_bounds(); b++) begin
    for (int e = 0; e < 2; e++) begin
      if (ovl_shadow[2*b+e] != 0) begin
        ovl_shadow[2*b+e] = 0;
        reg_write(OVL_BASE + 16'(4 * (2 * b + e)), 32'h0);
      end
    end
  end
  for (int l = 0; l < nl; l++)
    for (int s = 0; s < link_slots(l); s++) force_cand(l, s, 1 + (l + 3 * s) % 15, 16 + s);
  rate_start();
  log_point("rate every slot valid");
  rate_set(1'b1, 1'b0, tb_rand(nl), 2);
  rate_wait_ready(6 * RATE_ORBIT);
  rate_wait_ready(6 * RATE_ORBIT);
  rate_read_held();
  rate_set(1'b1, 1'b0, tb_rand(nl), 3);
  rate_wait_ready(8 * RATE_ORBIT);
  rate_wait_ready(8 * RATE_ORBIT);
  rate_read_held();
  rate_finish();
endtask
