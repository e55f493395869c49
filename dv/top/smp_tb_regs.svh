// REGISTER ADDRESSES
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_BUILD = 16'h0004;
localparam logic [15:0] REG_BUILD2 = 16'h0008;
localparam logic [15:0] REG_TIM_CFG = 16'h0010;
localparam logic [15:0] REG_ORBIT_LEN = 16'h0014;
localparam logic [15:0] REG_BC_LOAD = 16'h0018;
localparam logic [15:0] REG_TRIG_AGE = 16'h001C;
localparam logic [15:0] REG_LINK_CFG = 16'h0020;
localparam logic [15:0] REG_TIM_STATUS = 16'h0024;
localparam logic [15:0] REG_CMD = 16'h0028;
localparam logic [15:0] REG_STICKY = 16'h0030;
localparam logic [15:0] REG_IRQ_MASK = 16'h0034;
localparam logic [15:0] REG_LINK_UP = 16'h0040;
localparam logic [15:0] REG_LINK_FLAGGED = 16'h0050;
localparam logic [15:0] LNK_CFG = 16'h0000;
localparam logic [15:0] LNK_CMD = 16'h0004;
localparam logic [15:0] LNK_STATUS = 16'h0008;
localparam logic [15:0] LNK_STICKY = 16'h000C;
localparam logic [15:0] LNK_COUNT = 16'h0010;
localparam logic [15:0] LNK_BCID = 16'h0014;
localparam logic [15:0] OVL_BASE = 16'h4000;
localparam logic [15:0] ISO_BASE = 16'h5000;
localparam logic [15:0] ISO_SELF_BASE = 16'h5800;
localparam logic [15:0] REG_ISO_PT_MIN = 16'h0068;

// LNK_STATUS and LNK_STICKY bits
localparam int ST_RESET = 0;
localparam int ST_LOCK = 1;
localparam int ST_RUN = 2;
localparam int ST_START_MISSED = 3;
localparam int ST_ALIVE = 5;
localparam int ST_ADMITTED = 6;
localparam int ST_UP = 7;
localparam int ST_SNAP_PEND = 8;
localparam int STK_CRC = 0;
localparam int STK_BCID = 1;
localparam int STK_RX = 2;
localparam int STK_DOWN = 3;

typedef bit [MAX_LINKS-1:0] linkset_t;

// SHADOW OF THE CONFIGURATION
bit cfg_mask[MAX_LINKS];
bit cfg_auto[MAX_LINKS];
int cfg_delay[MAX_LINKS];
int cfg_offset[MAX_LINKS];
int cfg_bofs[MAX_LINKS];
int reg_orbit = 3564;
int reg_bc_load;
int reg_trig_age;
longint last_pulse_strobe;

function linkset_t single(int link);
  linkset_t set;
  set = '0;
  set[link] = 1'b1;
  return set;
endfunction

function linkset_t all_links();
  linkset_t set;
  set = '0;
  for (int l = 0; l < nl; l++) set[l] = 1'b1;
  return set;
endfunction

function logic [15:0] lnk_addr(int link, logic [15:0] offset);
  return 16'h1000 + 16'(32 * link) + offset;
endfunction

function string link_kind(int link);
  return (link < num_barrel) ? "barrel" : "endcap";
endfunction

// TRANSFERS
task reg_write_status(input logic [15:0] addr, input logic [31:0] data,
                      input logic [3:0] strb, output bit slverr);
  logic [31:0] rdata;
  apb_xfer(1'b1, addr, data, strb, rdata, slverr);
endtask

task reg_write(input logic [15:0] addr, input logic [31:0] data);
  bit slverr;
  reg_write_status(addr, data, 4'hF, slverr);
  if (slverr) tb_error($sformatf("write %04h = %08h refused", addr, data));
endtask

task reg_write_refused(input logic [15:0] addr, input logic [31:0] data);
  bit slverr;
  reg_write_status(addr, data, 4'hF, slverr);
  if (!slverr) tb_error($sformatf("write %04h = %08h not refused", addr, data));
endtask

task reg_read(input logic [15:0] addr, output logic [31:0] data);
  bit slverr;
  apb_xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  if (slverr) tb_error($sformatf("read %04h has PSLVERR", addr));
endtask

// A read with one wait state whose first access cycle starts at first_edge.
task reg_read_at(input logic [15:0] addr, input longint first_edge);
  logic [31:0] data;
  if (sys_edge > first_edge - 1) tb_error($sformatf("read %04h placed too late for edge %0d", addr, first_edge));
  while (sys_edge < first_edge - 1) @(posedge vif.clk_sys);
  reg_read(addr, data);
  if (sys_edge - 2 != first_edge)
    tb_error($sformatf("read %04h had its first access cycle at edge %0d, not %0d", addr, sys_edge - 2, first_edge));
endtask

task set_global(input int orbit, input int bc_load, input int trig_age);
  if (orbit != reg_orbit) begin
    reg_write(REG_ORBIT_LEN, 32'(orbit));
    reg_orbit = orbit;
  end
  reg_write(REG_BC_LOAD, 32'(bc_load));
  reg_bc_load = bc_load;
  reg_write(REG_TRIG_AGE, 32'(trig_age));
  reg_trig_age = trig_age;
endtask

task set_trig_age(input int age);
  reg_write(REG_TRIG_AGE, 32'(age));
  reg_trig_age = age;
endtask

// LINK CONFIGURATION, retried while a WR_DELAY change meets a busy alignment
task lnk_cfg_apply(input int link);
  logic [31:0] data;
  bit slverr;
  data = {4'h0, 12'(cfg_bofs[link]), 5'h0, 3'(cfg_offset[link]), 1'b0, 3'(cfg_delay[link]), 2'b00,
          cfg_auto[link], cfg_mask[link]};
  for (int attempt = 0; attempt < 40; attempt++) begin
    reg_write_status(lnk_addr(link, LNK_CFG), data, 4'hF, slverr);
    if (!slverr) return;
    wait_xings(1);
  end
  tb_error($sformatf("LNK_CFG of link %0d refused 40 times", link));
endtask

task lnk_cfg_apply_set(input linkset_t links);
  for (int l = 0; l < nl; l++) if (links[l]) lnk_cfg_apply(l);
endtask

// ALIGNMENT PULSE, requested early in a crossing so that the pulse crossing is known
task align_links(input linkset_t links);
  wait_cycle(1);
  if (links == all_links()) begin
    reg_write(REG_CMD, 32'h1);
    last_pulse_strobe = ((sys_edge - longint'(ttc_shift)) / CYC + 1) * CYC + longint'(ttc_shift);
    log_line($sformatf("pulse %0d %0d all", now_fs(), last_pulse_strobe));
    return;
  end
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    if ((sys_edge - longint'(ttc_shift)) % CYC > 6) wait_cycle(1);
    reg_write(lnk_addr(l, LNK_CMD), 32'h1);
    last_pulse_strobe = ((sys_edge - longint'(ttc_shift)) / CYC + 1) * CYC + longint'(ttc_shift);
    log_line($sformatf("pulse %0d %0d %0d", now_fs(), last_pulse_strobe, l));
  end
endtask

// STATUS SETS
task read_linkset(input logic [15:0] base, output linkset_t set);
  logic [31:0] data;
  set = '0;
  for (int w = 0; w < ((nl + 31) / 32); w++) begin
    reg_read(base + 16'(4 * w), data);
    for (int b = 0; b < 32; b++) if (32 * w + b < nl) set[32*w+b] = data[b];
  end
endtask

task clear_flags(input linkset_t links);
  linkset_t flagged;
  read_linkset(REG_LINK_FLAGGED, flagged);
  for (int l = 0; l < nl; l++) if (links[l] && flagged[l]) reg_write(lnk_addr(l, LNK_STICKY), 32'hF);
  reg_write(REG_STICKY, 32'h3);
endtask

task read_sticky(input int link, output logic [3:0] flags);
  logic [31:0] data;
  reg_read(lnk_addr(link, LNK_STICKY), data);
  flags = data[3:0];
endtask

task read_status(input int link, output logic [31:0] status);
  reg_read(lnk_addr(link, LNK_STATUS), status);
endtask

task wait_up(input linkset_t links, input int xings, output bit ok);
  linkset_t up;
  longint limit;
  limit = sys_edge + longint'(xings * CYC);
  ok = 1'b0;
  while (sys_edge < limit) begin
    read_linkset(REG_LINK_UP, up);
    if ((up & links) == links) begin
      ok = 1'b1;
      return;
    end
    wait_xings(1);
  end
endtask

// Waits for the next BCR and for the BCID latch of the crossing after it.
task wait_bcr_latch(output bit ok);
  longint start;
  longint seen;
  start = sys_edge;
  seen = ttc_last_bcr;
  ok = 1'b1;
  while (ttc_last_bcr == seen) begin
    @(posedge vif.clk_sys);
    if (sys_edge - start > longint'((2 * orbit_len + 4) * CYC)) begin
      ok = 1'b0;
      return;
    end
  end
  while (sys_edge < ttc_last_bcr + 1 + longint'(ttc_phase) + 2 * CYC) @(posedge vif.clk_sys);
endtask

// EVENT COUNTERS through a snapshot
task read_counts(input int link, output int code, output int frame);
  logic [31:0] data;
  reg_write(lnk_addr(link, LNK_CMD), 32'h2);
  for (int i = 0; i < 50; i++) begin
    reg_read(lnk_addr(link, LNK_STATUS), data);
    if (!data[ST_SNAP_PEND]) break;
  end
  if (data[ST_SNAP_PEND]) tb_error($sformatf("snapshot of link %0d never completed", link));
  reg_read(lnk_addr(link, LNK_COUNT), data);
  code  = int'(data[7:0]);
  frame = int'(data[15:8]);
endtask

task clear_counts(input linkset_t links);
  for (int l = 0; l < nl; l++) begin
    if (links[l]) begin
      reg_write(lnk_addr(l, LNK_COUNT), 32'h0);
      lk_cnt_code[l] = 0;
      lk_cnt_bad[l]  = 0;
      lk_cnt_fault[l] = 0;
    end
  end
endtask

// SYSTEM RESET
task sys_reset_assert();
  vif.rst_sys_n = 1'b0;
  log_line($sformatf("rsys %0d 0 %0d", now_fs(), sys_edge));
  timing_start = -1;
  tx_timing_run = 1'b0;
  reg_orbit = 3564;
  reg_bc_load = 0;
  reg_trig_age = 0;
  for (int l = 0; l < nl; l++) begin
    cfg_mask[l] = 1'b0;
    cfg_auto[l] = 1'b1;
    cfg_delay[l] = 4;
    cfg_offset[l] = 5;
    cfg_bofs[l] = 0;
  end
endtask

// Raises rst_sys_n a third of a period after edge E and returns at edge E + 2, the second edge
// that samples it high. That edge starts the first cycle after the release, so a transfer
// started on return has its setup phase in that cycle and an L1A forced at sys_edge is sampled
// in it.
task sys_reset_release();
  @(posedge vif.clk_sys);
  wait_until_fs(now_fs() + T_SYS_FS / 3);
  vif.rst_sys_n = 1'b1;
  log_line($sformatf("rsys %0d 1 %0d", now_fs(), sys_edge));
  repeat (2) @(posedge vif.clk_sys);
endtask
