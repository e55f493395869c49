// RESOLUTION MODEL TESTS
// A link edge on the strobe edge puts every pulse of that link into the window
// of dv/models/meta/smp_sync.v, so these tests move some links onto word edges.

// WR_DELAY that calibration stores when every step takes the pulse at the nominal edge.
function int meta_nominal_delay(int link);
  int frames[8];
  int border;
  int position;
  bit overlap;
  for (int d = 0; d < 8; d++) frames[d] = predict_slot_age(link, d, 4, 1'b0, overlap, position);
  border = 0;
  for (int d = 7; d > 0; d--) if (frames[d] != frames[0]) border = d;
  return (border + 4) % 8;
endfunction

// Every second link on a word edge, or with spread set, link l at l mod 4 UI
// after one, where a window of 0.30 ns also reaches the pulse. A link 1 UI
// after a word edge that takes the pulse one edge late stores one delay
// lower. These links are moved to a nominal delay of 1, whose late result
// reads one crossing younger, except link 21, moved to 0, whose late result
// wraps to 7.
task meta_word_edges(input bit spread);
  for (int l = 0; l < nl; l++) begin
    if (!spread && l % 2 != 0) continue;
    lk_phase[l] += (spread ? l % 4 : 0) - pos_mod(lk_phase[l], UI_PER_WORD);
    if (!spread || l % 4 != 1) continue;
    for (int w = 0; w < 8 && meta_nominal_delay(l) != ((l == 21) ? 0 : 1); w++)
      lk_phase[l] = pos_mod(lk_phase[l] + UI_PER_WORD, UI_PER_XING);
  end
endtask

// A link edge on the strobe edge that takes the pulse can leave the link one
// crossing older at minimum latency than the labels planned. Its sender is
// moved so that every link runs on the common age, as software would pick a
// common TRIG_AGE. The settings are taken as the engine left them, which
// eng_check has compared with the prediction, so that a link the prediction
// disagrees with still runs on its own calibration.
task meta_common_age(input int age);
  logic [31:0] data;
  int moved;
  moved = 0;
  for (int l = 0; l < nl; l++) begin
    reg_read(lnk_addr(l, LNK_CFG), data);
    cfg_mask[l] = data[0];
    cfg_delay[l] = int'(data[6:4]);
    cfg_offset[l] = int'(data[10:8]);
    cfg_bofs[l] = int'(data[27:16]);
    if (cfg_bofs[l] == age) continue;
    lk_label[l] = pos_mod(lk_label[l] + reg_orbit + age - cfg_bofs[l], reg_orbit);
    cfg_bofs[l] = age;
    moved++;
  end
  $display("caleng: %0d links moved onto age %0d", moved, age);
endtask

// 20 PHY RESETS PER LINK, LINKS ON OR NEAR WORD EDGES
task test_meta_phyreset(input int rounds, input bit spread);
  int target;
  random_phases(1'b0);
  meta_word_edges(spread);
  bring_up(16, 0, tb_rand(11), 0, 1'b1);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  for (int l = 0; l < nl; l++) phase_cal[l] = lk_phase[l];

  log_point("engine minimum latency");
  eng_run(all_links(), 0, "mode 0");
  eng_check(all_links(), 0, 0, "mode 0");
  meta_common_age(eng_common_age);
  eng_operational(all_links(), eng_common_age);
  eng_reset_rounds(rounds, "min");

  for (int l = 0; l < nl; l++) phase_cal[l] = lk_phase[l];
  target = eng_target(all_links());
  set_trig_age(target);
  log_point($sformatf("engine target %0d", target));
  eng_run(all_links(), 1, "mode 1");
  eng_check(all_links(), 1, target, "mode 1");
  meta_common_age(target);
  eng_operational(all_links(), target);
  eng_reset_rounds(rounds, "target");
endtask

// PULSE ON THE END-OF-FRAME WORD, ODD LINKS ON A WORD EDGE
// The engine sweep of every link passes the step whose arm window starts on
// the end-of-frame word. Odd links sit on word edges, even links one UI
// before one, and the step 0 BCID of every link is close to the orbit wrap.
task test_meta_corner();
  int frames;
  int on_eof[2];
  int position;
  int target;
  bit overlap;
  bit ok;
  for (int l = 0; l < nl; l++) lk_phase[l] = UI_PER_WORD * (l % 8) + ((l % 2 == 1) ? 0 : 19);
  bring_up(16, 6, 0, 0, 1'b0);
  log_check(1'b0);
  for (int l = 0; l < nl; l++) begin
    frames = predict_slot_age(l, 0, 4, 1'b0, overlap, position);
    lk_label[l] = pos_mod(-frames - (orbit_len - 2 + l % 3), orbit_len);
    phase_cal[l] = lk_phase[l];
  end

  // minimum latency
  log_point("engine minimum latency, pulse on the end-of-frame word");
  eng_run(all_links(), 0, "mode 0");
  eng_check(all_links(), 0, 0, "mode 0");
  check_arm_position(all_links());
  on_eof[0] = 0;
  on_eof[1] = 0;
  for (int l = 0; l < nl; l++) begin
    predict_engine(l, 0, 0);
    for (int d = 0; d < 8; d++) if (pre_arm[l][0][d] == 0) on_eof[(l < num_barrel) ? 0 : 1]++;
  end
  $display("corner: pulse on the end-of-frame word in %0d barrel and %0d endcap steps", on_eof[0],
           on_eof[1]);
  if (on_eof[0] == 0 || on_eof[1] == 0) tb_error("pulse on the end-of-frame word not reached");

  // every link on one age, then traffic and four rounds of PHY resets
  meta_common_age(eng_common_age);
  eng_operational(all_links(), eng_common_age);
  run_checked(20);
  eng_reset_rounds(4, "min");

  // target mode at the calibration phase
  for (int l = 0; l < nl; l++) phy_reset(l, phase_cal[l], 5, 0);
  wait_xings(10);
  target = eng_target(all_links());
  set_trig_age(target);
  log_point($sformatf("engine target %0d, pulse on the end-of-frame word", target));
  eng_run(all_links(), 1, "mode 1");
  eng_check(all_links(), 1, target, "mode 1");
  eng_operational(all_links(), target);
  wait_up(all_links(), 40, ok);
  if (!ok) tb_error("links not up after the target calibration");
  run_checked(20);
  eng_reset_rounds(4, "target");
endtask
