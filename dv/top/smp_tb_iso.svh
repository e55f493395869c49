// ISOLATION TABLES AS WRITTEN
int iso_shadow[512];
int iso_self_shadow[4];
int iso_pt_min_shadow;

// Draws of the random tables come from the seed alone, so that the other stimulus of a test
// keeps its random sequence.
function int iso_draw(int entry, int salt, int range);
  return int'(hash3(64'(entry), 64'(salt), 64'h150) % longint'(range));
endfunction

function int iso_entry(int roi_a, int roi_b, bit enable);
  return (int'(enable) << 16) | ((roi_b & 255) << 8) | (roi_a & 255);
endfunction

function int num_bounds();
  return num_barrel + 2 * num_endcap;
endfunction

// Link a (which 0) or link b (which 1) of a boundary of the boundary list.
function int bound_link(int boundary, int which);
  int hb;
  int he;
  int side;
  int sector;
  hb = num_barrel / 2;
  he = num_endcap / 2;
  if (boundary < num_barrel) begin
    side = boundary / hb;
    sector = boundary % hb;
    return (which == 0) ? boundary : side * hb + (sector + 1) % hb;
  end
  if (boundary < num_barrel + num_endcap) begin
    side = (boundary - num_barrel) / he;
    sector = (boundary - num_barrel) % he;
    return (which == 0) ? boundary : num_barrel + side * he + (sector + 1) % he;
  end
  side = (boundary - num_barrel - num_endcap) / he;
  sector = (boundary - num_barrel - num_endcap) % he;
  return (which == 0) ? side * hb + (sector * hb) / he : boundary - num_endcap;
endfunction

task iso_write_bound(input int boundary, input int entry, input int value);
  iso_shadow[2*boundary+entry] = value;
  reg_write(ISO_BASE + 16'(4 * (2 * boundary + entry)), 32'(value));
endtask

task iso_write_self(input int link_type, input int entry, input int value);
  iso_self_shadow[2*link_type+entry] = value;
  reg_write(ISO_SELF_BASE + 16'(4 * (2 * link_type + entry)), 32'(value));
endtask

task iso_write_pt_min(input int value);
  iso_pt_min_shadow = value;
  reg_write(REG_ISO_PT_MIN, 32'(value));
endtask

// Random entries on half the boundaries and a random ISO_PT_MIN, or all zero. Only entries
// that change are written.
task program_isolation(input bit random_table);
  int value;
  for (int e = 0; e < 2 * num_bounds(); e++) begin
    value = (random_table && iso_draw(e, 1, 2) == 0) ? iso_entry(iso_draw(e, 2, 4), iso_draw(e, 3, 4), 1) : 0;
    if (value != iso_shadow[e]) iso_write_bound(e / 2, e % 2, value);
  end
  for (int e = 0; e < 4; e++) begin
    value = random_table ? iso_entry(iso_draw(e, 4, 4), iso_draw(e, 5, 4), iso_draw(e, 6, 2) == 0) : 0;
    if (value != iso_self_shadow[e]) iso_write_self(e / 2, e % 2, value);
  end
  value = random_table ? iso_draw(0, 7, 6) : 0;
  if (value != iso_pt_min_shadow) iso_write_pt_min(value);
endtask

// After a system reset, which clears both tables and ISO_PT_MIN.
task restore_isolation();
  for (int e = 0; e < 2 * num_bounds(); e++)
    if (iso_shadow[e] != 0) reg_write(ISO_BASE + 16'(4 * e), 32'(iso_shadow[e]));
  for (int e = 0; e < 4; e++)
    if (iso_self_shadow[e] != 0) reg_write(ISO_SELF_BASE + 16'(4 * e), 32'(iso_self_shadow[e]));
  if (iso_pt_min_shadow != 0) reg_write(REG_ISO_PT_MIN, 32'(iso_pt_min_shadow));
endtask

// Entries on every boundary, and an overlap entry beside the first one that shares its
// candidate in link B, so that isolation partners are vetoed and marked candidates lose. The
// same-link entries 0 pair RoI 0, the commonest RoI of MODE_ISO.
task iso_dense_tables();
  int roi_a;
  int roi_b;
  int roi;
  for (int b = 0; b < num_bounds(); b++) begin
    roi_a = tb_rand(8);
    roi_b = tb_rand(8);
    iso_write_bound(b, 0, iso_entry(roi_a, roi_b, 1));
    iso_write_bound(b, 1, iso_entry(tb_rand(8), tb_rand(8), tb_rand(2) == 0));
    ovl_shadow[2*b] = iso_entry((roi_a + 1 + tb_rand(7)) % 8, roi_b, 1);
    reg_write(OVL_BASE + 16'(8 * b), 32'(ovl_shadow[2*b]));
  end
  for (int t = 0; t < 2; t++) begin
    iso_write_self(t, 0, iso_entry(0, 0, 1));
    roi = tb_rand(8);
    iso_write_self(t, 1, iso_entry(roi, (roi + 1 + tb_rand(7)) % 8, 1));
  end
endtask

// A transfer whose setup phase is cycle n - 2 completes in cycle n.
task iso_write_in_cycle(input logic [15:0] addr, input int value, input int cycle);
  bit slverr;
  @(posedge vif.clk_sys);
  while (grid_cycle(sys_edge) != pos_mod(cycle - 2, 11)) @(posedge vif.clk_sys);
  reg_write_status(addr, 32'(value), 4'hF, slverr);
  if (slverr) tb_error($sformatf("isolation write %04h refused", addr));
  if (grid_cycle(sys_edge - 1) != cycle)
    tb_error($sformatf("isolation write %04h completed in cycle %0d, not %0d", addr, grid_cycle(sys_edge - 1), cycle));
endtask

task iso_read_back();
  logic [31:0] data;
  bit slverr;
  for (int e = 0; e < 2 * num_bounds(); e++) reg_read(ISO_BASE + 16'(4 * e), data);
  reg_read(ISO_BASE + 16'(8 * num_bounds()), data);
  for (int e = 0; e < 4; e++) reg_read(ISO_SELF_BASE + 16'(4 * e), data);
  reg_read(ISO_SELF_BASE + 16'd16, data);
  reg_read(REG_ISO_PT_MIN, data);
  reg_read(REG_BUILD, data);
  if (data[27:24] != 4'd2 || data[31:28] != 4'd2) tb_error($sformatf("BUILD reads %08h", data));

  // byte strobes and bits above the fields
  reg_write_status(ISO_BASE + 16'd4, 32'hFFFF_FFFF, 4'h2, slverr);
  reg_read(ISO_BASE + 16'd4, data);
  reg_write_status(ISO_SELF_BASE + 16'd12, 32'hFFFF_FFFF, 4'h5, slverr);
  reg_read(ISO_SELF_BASE + 16'd12, data);
  reg_write_status(REG_ISO_PT_MIN, 32'hFFFF_FFF3, 4'hF, slverr);
  reg_read(REG_ISO_PT_MIN, data);
  reg_read(REG_ID, data);
  if (data != 32'h534D_0102) tb_error($sformatf("ID reads %08h", data));
endtask

task test_iso(input bit large_build);
  int age;
  int xings;
  int masked;
  int held_out;
  int damaged;
  int boundary;
  xings = large_build ? 24 : 80;
  random_phases(1'b0);
  bring_up(40, tb_rand(4), tb_rand(11), 0, 1'b0);
  align_min_latency(age);
  cand_mode = MODE_ISO;

  log_point("isolation entries on every boundary");
  iso_dense_tables();
  iso_write_pt_min(2 + tb_rand(5));
  wait_xings(2);
  run_checked(xings);

  log_point("ISO_PT_MIN 0");
  iso_write_pt_min(0);
  wait_xings(2);
  run_checked(xings / 2);

  // partners on a masked link, a link that is not admitted and a link with damaged frames
  log_point("partners on links that are not used");
  iso_write_pt_min(1);
  masked = bound_link(tb_rand(num_barrel), 1);
  held_out = bound_link(num_barrel + tb_rand(num_endcap), 1);
  damaged = bound_link(num_barrel + num_endcap + tb_rand(num_endcap), 1);
  if (damaged == held_out) damaged = num_barrel + (held_out - num_barrel + num_endcap / 2) % num_endcap;
  cfg_mask[masked] = 1'b1;
  lnk_cfg_apply(masked);
  cfg_bofs[held_out] = age + 1;
  lnk_cfg_apply(held_out);
  lk_err_every[damaged] = 37;
  wait_xings(3);
  run_checked(xings / 2);
  lk_err_every[damaged] = 0;
  cfg_mask[masked] = 1'b0;
  lnk_cfg_apply(masked);
  cfg_bofs[held_out] = age;
  lnk_cfg_apply(held_out);
  wait_xings(4);

  // writes completing in every cycle of a crossing, checked throughout
  log_point("isolation writes in every cycle");
  log_check(1'b1);
  for (int k = 0; k < 11; k++) begin
    iso_write_in_cycle(REG_ISO_PT_MIN, 15, k);
    iso_write_in_cycle(REG_ISO_PT_MIN, 1, k);
    iso_pt_min_shadow = 1;
    if (!large_build || k % 2 == 0) begin
      iso_write_in_cycle(ISO_SELF_BASE + 16'd8, 0, k);
      iso_write_in_cycle(ISO_SELF_BASE + 16'd8, iso_self_shadow[2], k);
    end
    if (!large_build || k % 2 == 1) begin
      boundary = tb_rand(num_bounds());
      iso_write_in_cycle(ISO_BASE + 16'(8 * boundary), 0, k);
      iso_write_in_cycle(ISO_BASE + 16'(8 * boundary), iso_shadow[2*boundary], k);
    end
  end
  wait_xings(2);
  log_check(1'b0);
  wait_xings(3);

  log_point("isolation read-back");
  iso_read_back();
  wait_xings(2);
endtask
