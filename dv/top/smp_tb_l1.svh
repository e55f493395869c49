// LEVEL-1 REGISTERS
localparam logic [15:0] REG_IRQ_STATUS = 16'h0038;
localparam logic [15:0] REG_L1_CFG = 16'h3000;
localparam logic [15:0] REG_L1_STATUS = 16'h3004;
localparam logic [15:0] REG_L1_EVCNT = 16'h3008;
localparam logic [15:0] REG_L1_OVF = 16'h300C;
localparam logic [15:0] REG_L1_STICKY = 16'h3010;
localparam logic [31:0] L1_CFG_RESET = 32'h0000_6164;

// TRIGGER AND READY CONTROLS
// Rates are per crossing in 1/65536. The defaults give the background traffic of the
// other tests, which the readout model does not check.
int l1_rate = 13500;
int l1_burst_rate = 0;  // start of a burst of L1As in consecutive crossings
int l1_burst_max = 12;
int ecr_rate = 720;
int ready_rate = 32768;  // per cycle
int stall_rate = 0;  // start of a long ro_tready stall, per crossing
int stall_max = 2000;  // cycles
bit l1_quiet;  // no L1A and no ECR
bit l1_at_last;  // L1A in every cycle in which a last beat transfers
bit ready_hold_low;
longint l1_force_edge = -1;  // extra L1A sampled in this cycle
longint ecr_force_edge = -1;
longint stall_until;
int burst_left;
int l1_slot = -1;  // cycle of this crossing's L1A
longint l1_fired_crossing = -1;
longint l1_fired;  // L1As driven since the start of the run
longint l1_fired_edge = -1;
int ecr_slot = -1;

int l1_latency = 100;
int l1_window = 1;
int l1_threshold = 6;

function int draw(longint cycle, longint salt, int range);
  return int'(hash3(64'(cycle), 64'(salt), 64'h4C31) % longint'(range));
endfunction

// Crossing and cycle in the grid of the timing unit, or of the free-running count before it starts.
function longint grid_crossing(longint cycle);
  if (timing_start < 0) return cycle / CYC;
  return (cycle - timing_start - 1 - longint'(ttc_phase) + 1100 * CYC) / CYC;
endfunction

function int grid_cycle(longint cycle);
  if (timing_start < 0) return int'(cycle % CYC);
  return int'((cycle - timing_start - 1 - longint'(ttc_phase) + 1100 * CYC) % CYC);
endfunction

// Called at the falling edge of the cycle in which the pulse is sampled. The specification
// does not say what a second L1A in one crossing does, so at most one is sent per crossing.
function bit l1a_next(longint cycle, bit last_beat);
  bit fire;
  if (grid_cycle(cycle) == 0) begin
    l1_slot = -1;
    if (burst_left > 0) begin
      burst_left--;
      l1_slot = draw(cycle, 1, 11);
    end else if (l1_burst_rate > 0 && draw(cycle, 2, 65536) < l1_burst_rate) begin
      burst_left = 1 + draw(cycle, 3, l1_burst_max);
      l1_slot = draw(cycle, 1, 11);
    end else if (draw(cycle, 4, 65536) < l1_rate) begin
      l1_slot = draw(cycle, 1, 11);
    end
  end
  fire = !l1_quiet && (grid_cycle(cycle) == l1_slot || (l1_at_last && last_beat));

  // none between the BCR that starts the timing unit and its first strobe, where the model
  // has no crossing
  if (timing_start >= 0 && cycle > timing_start && cycle <= timing_start + longint'(ttc_phase)) fire = 1'b0;
  fire = fire || cycle == l1_force_edge;
  if (fire && grid_crossing(cycle) == l1_fired_crossing) fire = 1'b0;
  if (fire) begin
    l1_fired_crossing = grid_crossing(cycle);
    l1_fired++;
    l1_fired_edge = cycle;
  end
  return fire;
endfunction

function bit ecr_next(longint cycle);
  if (cycle == ecr_force_edge) return 1'b1;
  if (grid_cycle(cycle) == 0) ecr_slot = (draw(cycle, 5, 65536) < ecr_rate) ? draw(cycle, 6, 11) : -1;
  return !l1_quiet && grid_cycle(cycle) == ecr_slot;
endfunction

// Called at the rising cycle that starts cycle cycle.
function bit ready_next(longint cycle);
  bit ready;
  if (ready_hold_low || cycle < stall_until) begin
    ready = 1'b0;
  end else if (stall_rate > 0 && grid_cycle(cycle) == 0 && draw(cycle, 7, 65536) < stall_rate) begin
    stall_until = cycle + 50 + longint'(draw(cycle, 8, stall_max));
    ready = 1'b0;
  end else begin
    ready = draw(cycle, 9, 65536) < ready_rate;
  end
  pins_ready(cycle, ready);
  return ready;
endfunction

// PIN LOG
// Tests that check irq write irq and ro_tready to pins.log at every change. The readout model
// checks irq in every cycle from it, and places each parity error on the ro_tready it saw.
int pins_fd;
int pins_ready_level = -1;
int pins_irq_level = -1;

function void pins_ready(longint cycle, bit level);
  if (pins_fd == 0 || int'(level) == pins_ready_level) return;
  pins_ready_level = int'(level);
  $fwrite(pins_fd, "ready %0d %0d\n", cycle, level);
  $fflush(pins_fd);
endfunction

// irq is a register, sampled at the falling edge of the cycle.
task pins_start();
  string dir;
  dir = "build/verif/run";
  void'($value$plusargs("logdir=%s", dir));
  pins_fd = $fopen({dir, "/pins.log"}, "w");
  if (pins_fd == 0) begin
    tb_error("cannot open pins.log");
    return;
  end
  fork
    forever begin
      @(negedge vif.clk_sys);
      if (int'(vif.irq) != pins_irq_level) begin
        pins_irq_level = int'(vif.irq);
        $fwrite(pins_fd, "irq %0d %0d\n", sys_edge, pins_irq_level);
        $fflush(pins_fd);
      end
    end
  join_none
endtask

// REGISTER STEPS
// L1_CFG is written with the trigger quiet around it, because the new value applies from
// the crossing after the write.
task l1_config(input int latency, input int window, input int threshold);
  bit quiet;
  quiet = l1_quiet;
  l1_quiet = 1'b1;
  wait_xings(2);
  reg_write(REG_L1_CFG, {17'h0, 3'(threshold), 2'b00, 2'(window), 1'b0, 7'(latency)});
  l1_latency = latency;
  l1_window = window;
  l1_threshold = threshold;
  wait_xings(2);
  l1_quiet = quiet;
  log_point($sformatf("L1_CFG latency %0d window %0d threshold %0d", latency, window, threshold));
endtask

task l1_expect(input logic [15:0] addr, input logic [31:0] want, input logic [31:0] care,
               input string where);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & care) != (want & care))
    tb_error($sformatf("%s: %04h reads %08h, expected %08h on bits %08h", where, addr, data, want, care));
endtask

task l1_traffic(input int l1, input int burst, input int ecr, input int ready, input int stall);
  l1_rate = l1;
  l1_burst_rate = burst;
  ecr_rate = ecr;
  ready_rate = ready;
  stall_rate = stall;
endtask

// Stops the trigger and lets the derandomizer empty.
task l1_drain(input int xings);
  l1_quiet = 1'b1;
  ready_hold_low = 1'b0;
  stall_until = 0;
  stall_rate = 0;
  ready_rate = 65536;
  wait_xings(xings);
  l1_expect(REG_L1_STATUS, 32'h0, 32'hF, "drained");
endtask

task l1_setup(input int orbit);
  int age;
  l1_quiet = 1'b1;
  random_phases(1'b0);
  bring_up(orbit, tb_rand(4), tb_rand(11), 0, 1'b1);
  align_min_latency(age);
  log_check(1'b1);
  l1_expect(REG_L1_CFG, L1_CFG_RESET, 32'hFFFF_FFFF, "reset value");
endtask

// Waits for FILLED, so that windows of every legal latency reach written records only.
task l1_wait_filled();
  logic [31:0] data;
  for (int i = 0; i < 200; i++) begin
    reg_read(REG_L1_STATUS, data);
    if (data[5]) return;
    wait_xings(4);
  end
  tb_error("L1_STATUS.FILLED never set");
endtask

// RANDOM STREAMS
task test_l1(input int xings);
  int windows[3];
  int latency;
  l1_setup(32);
  // records made before the check window are not predicted by the model
  wait_xings(132);
  l1_wait_filled();
  l1_quiet = 1'b0;
  for (int window = 1; window <= 3; window++) begin
    for (int pick = 0; pick < 3; pick++) begin
      latency = (pick == 0) ? 127 : (pick == 1) ? window + 1 : window + 1 + tb_rand(127 - window);
      l1_config(latency, window, 1 + tb_rand(7));
      case (tb_rand(4))
        0: l1_traffic(65536, 0, 2000, 65536, 0);  // one in every crossing
        1: l1_traffic(8000, 3000, 2000, 40000, 2000);  // bursts and long stalls
        2: l1_traffic(20000, 0, 3000, 16000, 0);  // slow reader
        default: l1_traffic(30000, 2000, 1500, 58000, 600);
      endcase
      log_point($sformatf("stream window %0d latency %0d", window, latency));
      ecr_force_edge = sys_edge + longint'(xings) / 2 * CYC;
      wait_xings(xings);
    end
  end
  l1_drain(120);
  log_check(1'b0);
endtask

// DERANDOMIZER FULL
task test_l1_full();
  logic [31:0] data;
  l1_setup(32);
  wait_xings(132);
  l1_wait_filled();
  reg_write(REG_IRQ_MASK, 32'h80);
  l1_config(40, 3, 4);

  // L1A in every crossing against a stalled stream: busy at 4 events, full at 8
  log_point("long stall");
  l1_traffic(65536, 0, 0, 0, 0);
  ready_hold_low = 1'b1;
  l1_quiet = 1'b0;
  wait_xings(6);
  l1_expect(REG_L1_STATUS, 32'h30, 32'h30, "stall, busy");
  wait_xings(20);
  l1_expect(REG_L1_STATUS, 32'h38, 32'h3F, "stall, full");
  wait_xings(400);
  reg_read(REG_L1_OVF, data);
  if (data < 32'd300) tb_error($sformatf("L1_OVF %0d after 400 crossings of refusals", data));
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "overflow sticky");
  l1_expect(REG_IRQ_STATUS, 32'h80, 32'h80, "IRQ_STATUS bit 7");
  if (!vif.irq) tb_error("irq low with L1_STICKY.OVERFLOW set and unmasked");

  // stream resumes with L1As still in every crossing, and in each cycle of a last beat
  log_point("release with an L1A at every last beat");
  ready_hold_low = 1'b0;
  l1_traffic(65536, 0, 0, 65536, 0);
  l1_at_last = 1'b1;
  wait_xings(150);
  l1_at_last = 1'b0;

  // short stalls while full, so that the window corner repeats
  log_point("repeated stalls");
  l1_config(20, 2, 7);
  l1_traffic(40000, 8000, 1000, 50000, 8000);
  wait_xings(300);
  l1_drain(150);
  reg_write(REG_L1_STICKY, 32'h1);
  repeat (4) @(posedge vif.clk_sys);
  if (vif.irq) tb_error("irq high after L1_STICKY was cleared");
  log_check(1'b0);
endtask

// OVERFLOW COUNTER SATURATION
localparam longint L1_OVF_MAX = 65535;

longint l1_stall_base;  // l1_fired when the stalled derandomizer was empty

// Refused L1As since l1_stall_base, with ro_tready held low from there on.
function longint l1_refused();
  longint count;
  count = l1_fired - l1_stall_base - 8;
  return (count < 0) ? 0 : count;
endfunction

function longint l1_saturate(longint count);
  return (count > L1_OVF_MAX) ? L1_OVF_MAX : count;
endfunction

// An L1A driven in the last few cycles before the read may not be counted yet.
task l1_expect_ovf(input string where);
  logic [31:0] data;
  longint low;
  longint high;
  low = l1_refused();
  if (sys_edge - l1_fired_edge < 8 && low > 0) low--;
  reg_read(REG_L1_OVF, data);
  high = l1_refused();
  low  = l1_saturate(low);
  high = l1_saturate(high);
  if (longint'(data) < low || longint'(data) > high)
    tb_error($sformatf("%s: L1_OVF reads %0d, expected %0d to %0d", where, data, low, high));
endtask

task l1_wait_refused(input longint count);
  while (l1_refused() < count) @(posedge vif.clk_sys);
endtask

task test_l1_ovf();
  logic [31:0] data;
  longint first_fired;
  longint low;
  longint high;
  longint number;
  longint advance;
  bit slverr;
  bit ok;
  longint steps[8] = '{1000, 30000, 65000, 65533, 65534, 65535, 65536, 65537};
  l1_setup(32);
  wait_xings(132);
  l1_wait_filled();
  reg_write(REG_IRQ_MASK, 32'h80);
  l1_config(2, 1, 1);
  l1_expect(REG_L1_OVF, 32'h0, 32'hFFFF_FFFF, "L1_OVF before the stall");
  l1_expect(REG_L1_STICKY, 32'h0, 32'h1, "L1_STICKY before the stall");
  first_fired = l1_fired;
  reg_read(REG_L1_EVCNT, data);
  number = longint'(data);

  // L1A in every crossing against a stalled stream
  log_point("stall with an L1A in every crossing");
  l1_traffic(65536, 0, 0, 0, 0);
  ready_hold_low = 1'b1;
  l1_stall_base = l1_fired;
  l1_quiet = 1'b0;
  wait_xings(12);
  l1_expect(REG_L1_STATUS, 32'h38, 32'h3F, "full");
  l1_expect_ovf("first refusals");
  wait_xings(8);

  // Saturation takes 65,535 crossings at one L1A each. The link clocks are stopped over that
  // stretch, because the link domains and their frame log would take most of the run time.
  log_check(1'b0);
  log_point("link clocks stopped");
  for (int l = 0; l < nl; l++) lk_stop[l] = 1'b1;
  foreach (steps[i]) begin
    l1_wait_refused(steps[i]);
    l1_expect_ovf($sformatf("%0d refusals", steps[i]));
  end
  wait_xings(50);
  l1_expect_ovf("past saturation");
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "overflow sticky");
  l1_expect(REG_IRQ_STATUS, 32'h80, 32'h80, "IRQ_STATUS bit 7");
  if (!vif.irq) tb_error("irq low with L1_STICKY.OVERFLOW set and unmasked");
  low = l1_fired - first_fired - 1;
  reg_read(REG_L1_EVCNT, data);
  high = l1_fired - first_fired;
  advance = (longint'(data) - number) & 64'hFF_FFFF;
  if (advance < low || advance > high)
    tb_error($sformatf("L1_EVCNT %0d after %0d L1As from %0d", data, high, number));
  reg_write_status(REG_L1_OVF, 32'hFFFF_FFFF, 4'h0, slverr);
  l1_expect_ovf("write without strobes");

  // links realign on their own once their clocks return
  for (int l = 0; l < nl; l++) lk_stop[l] = 1'b0;
  log_point("link clocks restarted");
  wait_up(all_links(), 40, ok);
  if (!ok) tb_error("links not up after their clocks returned");
  wait_xings(2);
  clear_flags(all_links());
  log_check(1'b1);
  l1_expect_ovf("links up again");

  // the first event stored after the refusals carries LOST and the advanced number
  log_point("release");
  l1_traffic(65536, 0, 0, 65536, 0);
  ready_hold_low = 1'b0;
  wait_xings(30);
  l1_drain(20);
  l1_expect(REG_L1_OVF, 32'(L1_OVF_MAX), 32'hFFFF_FFFF, "saturated after the release");

  // a write with any strobe clears the saturated counter, and counting starts again from zero
  log_point("clear at saturation");
  reg_write_status(REG_L1_OVF, 32'hFFFF_FFFF, 4'h8, slverr);
  l1_expect(REG_L1_OVF, 32'h0, 32'hFFFF_FFFF, "cleared from saturation");
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "flag kept by the L1_OVF clear");
  ready_hold_low = 1'b1;
  l1_stall_base = l1_fired;
  l1_quiet = 1'b0;
  l1_wait_refused(3);
  l1_quiet = 1'b1;
  wait_xings(1);
  l1_expect_ovf("three refusals after the clear");
  l1_drain(30);
  reg_write(REG_L1_STICKY, 32'h1);
  l1_expect(REG_L1_STICKY, 32'h0, 32'h1, "W1C");
  repeat (4) @(posedge vif.clk_sys);
  if (vif.irq) tb_error("irq high after L1_STICKY was cleared");
  log_check(1'b0);
endtask

// SYSTEM RESET IN MID-READOUT
// Settings kept across a system reset
int l1_saved_orbit;
int l1_saved_bc_load;
int l1_saved_age;
int l1_saved_phase;
int l1_saved_delay[MAX_LINKS];
int l1_saved_offset[MAX_LINKS];
int l1_saved_bofs[MAX_LINKS];

task l1_save_setup();
  l1_saved_orbit = reg_orbit;
  l1_saved_bc_load = reg_bc_load;
  l1_saved_age = reg_trig_age;
  l1_saved_phase = ttc_phase;
  for (int l = 0; l < nl; l++) begin
    l1_saved_delay[l] = cfg_delay[l];
    l1_saved_offset[l] = cfg_offset[l];
    l1_saved_bofs[l] = cfg_bofs[l];
  end
endtask

// Timing restarts at the next BCR after a system reset.
task l1_restart_timing();
  reg_write(REG_TIM_CFG, 32'(l1_saved_phase));
  set_global(l1_saved_orbit, l1_saved_bc_load, 0);
  for (int i = 0; i < 2 * orbit_len + 4 && timing_start < 0; i++) wait_xings(1);
  if (timing_start < 0) tb_error("no BCR after the system reset");
endtask

task l1_restore_links();
  for (int e = 0; e < 2 * (num_barrel + 2 * num_endcap); e++)
    reg_write(OVL_BASE + 16'(4 * e), 32'(ovl_shadow[e]));
  restore_isolation();
  for (int l = 0; l < nl; l++) begin
    cfg_auto[l] = 1'b0;
    cfg_delay[l] = l1_saved_delay[l];
    cfg_offset[l] = l1_saved_offset[l];
    cfg_bofs[l] = l1_saved_bofs[l];
    lnk_cfg_apply(l);
  end
  go_operational(all_links(), l1_saved_age, '0);
endtask

// Fills the derandomizer against a stalled stream, then sends one more L1A, which is refused,
// distance cycles before rst_sys_n is asserted. Reads in the first cycles after the release
// expect the reset values. The first events after the reset are checked by the model, with
// windows that reach before crossing 0 unless the links are restored first.
task l1_refusal_before_reset(input int distance, input int window, input bit restore);
  logic [31:0] data;
  longint refusal_edge;
  log_point($sformatf("refused L1A %0d cycles before rst_sys_n", distance));
  l1_traffic(65536, 0, 0, 0, 0);
  ready_hold_low = 1'b1;
  l1_quiet = 1'b0;
  wait_xings(12);
  l1_quiet = 1'b1;
  wait_xings(1);
  l1_expect(REG_L1_STATUS, 32'h18, 32'h1F, "full before the reset");
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "overflow before the reset");
  reg_read(REG_L1_OVF, data);
  reg_read(REG_L1_EVCNT, data);

  @(posedge vif.clk_sys);
  refusal_edge = sys_edge + 1;
  l1_force_edge = refusal_edge;
  while (sys_edge < refusal_edge + longint'(distance)) @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 4);
  sys_reset_assert();
  wait_xings(2);
  ready_hold_low = 1'b0;
  sys_reset_release();
  l1_expect(REG_L1_EVCNT, 32'h0, 32'hFFFF_FFFF, "event number after the reset");
  l1_expect(REG_L1_OVF, 32'h0, 32'hFFFF_FFFF, "L1_OVF after the reset");
  l1_expect(REG_L1_STICKY, 32'h0, 32'hFFFF_FFFF, "L1_STICKY after the reset");
  l1_expect(REG_L1_STATUS, 32'h10, 32'h3F, "L1_STATUS after the reset");
  l1_expect(REG_IRQ_STATUS, 32'h0, 32'h80, "IRQ_STATUS bit 7 after the reset");
  l1_expect(REG_L1_CFG, L1_CFG_RESET, 32'hFFFF_FFFF, "L1_CFG after the reset");
  l1_latency = 100;
  l1_window = 1;
  l1_threshold = 6;

  l1_restart_timing();
  if (restore) begin
    l1_restore_links();
    log_check(1'b1);
    wait_xings(12);
    l1_config(4 + tb_rand(8), window, 1 + tb_rand(7));
  end else begin
    l1_config(40 + tb_rand(80), window, 1 + tb_rand(7));
  end
  l1_traffic(30000, 0, 0, 40000, 0);
  l1_quiet = 1'b0;
  wait_xings(20);
  l1_drain(60);
  log_check(1'b0);
endtask

task test_l1_reset();
  int distances[6] = '{1, 2, 3, 6, 11, 17};
  longint stall_crossing;
  l1_setup(32);
  wait_xings(132);
  l1_wait_filled();
  l1_config(12, 2, 3);
  l1_traffic(40000, 0, 0, 6000, 0);
  l1_quiet = 1'b0;
  wait_xings(30);
  log_check(1'b0);

  // the stream stalls in the middle of an event, then rst_sys_n alone
  log_point("system reset with the stream stalled");
  l1_quiet = 1'b1;
  l1_traffic(0, 0, 0, 65536, 0);
  wait_xings(40);

  // One L1A in cycle 1 of crossing t. Its header is offered in cycle 9 of crossing t + 1 and its
  // 21 beats run into crossing t + 3, so a stall from cycle 5 of crossing t + 2 is inside the event.
  while (grid_cycle(sys_edge + 1) != 1) @(posedge vif.clk_sys);
  l1_force_edge = sys_edge + 1;
  stall_crossing = grid_crossing(sys_edge + 1) + 2;
  while (grid_crossing(sys_edge + 1) != stall_crossing || grid_cycle(sys_edge + 1) != 5) @(posedge vif.clk_sys);
  ready_hold_low = 1'b1;
  wait_xings(3);
  l1_save_setup();
  @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 4);
  sys_reset_assert();
  wait_xings(5);
  ready_hold_low = 1'b0;
  sys_reset_release();
  l1_force_edge = sys_edge;

  // an L1A and a write in the first cycle after the release: the write is served, the
  // L1A is ignored because the timing unit waits for a BCR
  l1_quiet = 1'b1;
  reg_write(REG_L1_CFG, {17'h0, 3'd2, 2'b00, 2'd3, 1'b0, 7'd127});
  l1_latency = 127;
  l1_window = 3;
  l1_threshold = 2;
  l1_expect(REG_L1_CFG, 32'h0000_237F, 32'hFFFF_FFFF, "write in the first cycle after reset");
  l1_expect(REG_L1_EVCNT, 32'h0, 32'hFFFF_FFFF, "event number after reset");
  l1_expect(REG_L1_STATUS, 32'h10, 32'h3F, "status after reset");
  l1_expect(REG_L1_OVF, 32'h0, 32'hFFFF_FFFF, "L1_OVF after reset");

  // windows reach before crossing 0 until crossing 127
  l1_traffic(20000, 0, 0, 50000, 0);
  l1_quiet = 1'b0;
  l1_restart_timing();
  wait_xings(100);
  l1_expect(REG_L1_STATUS, 32'h10, 32'h30, "busy before FILLED");
  l1_restore_links();
  log_check(1'b1);
  l1_wait_filled();
  wait_xings(60);
  l1_drain(150);
  log_check(1'b0);

  // a refused L1A in the last crossings before the reset, the last run with the links restored
  foreach (distances[i]) l1_refusal_before_reset(distances[i], 1 + i % 3, i == $size(distances) - 1);
endtask

// REGISTERS
task test_l1_regs();
  logic [31:0] data;
  bit slverr;
  int age;
  random_phases(1'b0);
  l1_quiet = 1'b1;
  bring_up(32, 0, tb_rand(11), 0, 1'b1);
  l1_expect(REG_L1_CFG, L1_CFG_RESET, 32'hFFFF_FFFF, "reset value");
  l1_expect(REG_L1_STATUS, 32'h10, 32'h3F, "before FILLED");
  l1_expect(REG_L1_OVF, 32'h0, 32'hFFFF_FFFF, "L1_OVF reset");
  l1_expect(REG_L1_STICKY, 32'h0, 32'hFFFF_FFFF, "L1_STICKY reset");
  align_min_latency(age);
  log_check(1'b1);

  // L1_CFG bounds, each write followed by a read that the model checks
  log_point("L1_CFG bounds");
  for (int window = 0; window <= 3; window++) begin
    for (int latency = window - 1; latency <= window + 2; latency++) begin
      if (latency < 0) continue;
      reg_write_status(REG_L1_CFG, {17'h0, 3'd5, 2'b00, 2'(window), 1'b0, 7'(latency)}, 4'hF, slverr);
      if (slverr != (window == 0 || latency < window + 1))
        tb_error($sformatf("L1_CFG window %0d latency %0d: PSLVERR %0d", window, latency, slverr));
      reg_read(REG_L1_CFG, data);
    end
  end
  for (int threshold = 0; threshold <= 7; threshold++) begin
    reg_write_status(REG_L1_CFG, {17'h0, 3'(threshold), 2'b00, 2'd1, 1'b0, 7'd127}, 4'hF, slverr);
    if (slverr != (threshold == 0)) tb_error($sformatf("L1_CFG threshold %0d: PSLVERR %0d", threshold, slverr));
  end
  reg_write_status(REG_L1_CFG, 32'hFFFF_FFFF, 4'hF, slverr);
  reg_read(REG_L1_CFG, data);
  reg_write_status(REG_L1_CFG, 32'h0000_0002, 4'h1, slverr);
  reg_write_status(REG_L1_CFG, 32'h0000_0004, 4'h1, slverr);
  reg_write_status(REG_L1_CFG, 32'h0000_0000, 4'h2, slverr);
  reg_write_status(REG_L1_CFG, 32'h0000_0000, 4'h0, slverr);
  reg_write_status(REG_L1_CFG, 32'h0000_0000, 4'hC, slverr);
  reg_read(REG_L1_CFG, data);
  reg_write_status(REG_L1_STATUS, 32'hFFFF_FFFF, 4'hF, slverr);
  reg_write_status(REG_L1_EVCNT, 32'hFFFF_FFFF, 4'hF, slverr);
  l1_config(10, 2, 3);

  // event numbers, ECR, and L1A with ECR in one cycle
  log_point("event numbers");
  l1_traffic(65536, 0, 0, 65536, 0);
  l1_quiet = 1'b0;
  wait_xings(9);
  l1_quiet = 1'b1;
  wait_xings(2);
  reg_read(REG_L1_EVCNT, data);
  if (data == 0) tb_error("L1_EVCNT still 0 after L1As");
  ecr_force_edge = sys_edge + 3;
  wait_xings(1);
  l1_expect(REG_L1_EVCNT, 32'h0, 32'hFFFF_FFFF, "after ECR");
  @(posedge vif.clk_sys);
  l1_force_edge = sys_edge + 4;
  ecr_force_edge = sys_edge + 4;
  wait_xings(2);
  l1_expect(REG_L1_EVCNT, 32'h1, 32'hFFFF_FFFF, "after L1A with ECR");
  wait_xings(132);
  l1_expect(REG_L1_STATUS, 32'h20, 32'h3F, "after FILLED");

  // overflow counter and flag, irq bit 7
  log_point("overflow");
  reg_write(REG_IRQ_MASK, 32'h80);
  ready_hold_low = 1'b1;
  l1_quiet = 1'b0;
  wait_xings(20);
  l1_quiet = 1'b1;
  wait_xings(1);
  l1_expect(REG_L1_STATUS, 32'h38, 32'h3F, "full");
  reg_read(REG_L1_OVF, data);
  if (data == 0) tb_error("L1_OVF 0 after refused L1As");
  l1_expect(REG_IRQ_STATUS, 32'h80, 32'h80, "IRQ_STATUS bit 7");
  if (!vif.irq) tb_error("irq low with the overflow flag set and unmasked");
  reg_write_status(REG_L1_OVF, 32'h0, 4'h0, slverr);
  reg_read(REG_L1_OVF, data);
  if (data == 0) tb_error("L1_OVF cleared by a write without strobes");
  reg_write_status(REG_L1_OVF, 32'h0, 4'h4, slverr);
  l1_expect(REG_L1_OVF, 32'h0, 32'hFFFF_FFFF, "after clear");
  reg_write_status(REG_L1_STICKY, 32'h0, 4'hF, slverr);
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "W1C of 0");
  reg_write_status(REG_L1_STICKY, 32'h1, 4'hE, slverr);
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "W1C without its strobe");
  reg_write(REG_L1_STICKY, 32'h1);
  l1_expect(REG_L1_STICKY, 32'h0, 32'h1, "W1C");
  repeat (4) @(posedge vif.clk_sys);
  if (vif.irq) tb_error("irq high after the overflow flag was cleared");

  // A refused L1A sampled in the first access cycle of the L1_OVF clear and of the W1C, so
  // that it is counted in the completing cycle, after the clear.
  log_point("clear meets overflow");
  @(posedge vif.clk_sys);
  l1_force_edge = sys_edge + 1;
  reg_write_status(REG_L1_OVF, 32'h0, 4'hF, slverr);
  l1_expect(REG_L1_OVF, 32'h1, 32'hFFFF_FFFF, "overflow counted after the clear");
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "flag of an overflow counted after the clear");
  wait_xings(1);
  @(posedge vif.clk_sys);
  l1_force_edge = sys_edge + 1;
  reg_write_status(REG_L1_STICKY, 32'h1, 4'hF, slverr);
  l1_expect(REG_L1_STICKY, 32'h1, 32'h1, "W1C and overflow in one cycle");
  reg_read(REG_L1_OVF, data);
  ready_hold_low = 1'b0;
  l1_drain(100);

  // the first event stored after the refusals carries LOST
  l1_force_edge = sys_edge + 5;
  l1_drain(40);
  reg_write(REG_L1_STICKY, 32'h1);
  l1_expect(REG_L1_STICKY, 32'h0, 32'h1, "final W1C");
  log_check(1'b0);
endtask

// READOUT RATE
// ro_tready held high, windows 1 to 3, an L1A in every crossing and random L1A streams. The
// offer rule is checked by smp_tb_romon (+ro_rate) and the content by the readout model.
task test_l1_rate(input int xings);
  int latency;
  l1_setup(32);
  wait_xings(132);
  l1_wait_filled();
  for (int window = 1; window <= 3; window++) begin
    for (int pick = 0; pick < 3; pick++) begin
      latency = (pick == 0) ? window + 1 : window + 1 + tb_rand(127 - window);
      l1_config(latency, window, 1 + tb_rand(7));
      case (pick)
        0: l1_traffic(65536, 0, 0, 65536, 0);  // one in every crossing
        1: l1_traffic(24000, 8000, 0, 65536, 0);  // bursts
        default: l1_traffic(12000, 0, 0, 65536, 0);  // sparse
      endcase
      log_point($sformatf("rate window %0d latency %0d", window, latency));
      l1_quiet = 1'b0;
      wait_xings(xings);
      l1_drain(60);
    end
  end
  log_check(1'b0);
endtask
