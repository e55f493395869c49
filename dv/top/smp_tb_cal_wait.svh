// SELECTED LINKS WAITING FOR THE ENGINE
// Every link runs in the trigger on the predicted settings, written by hand, before the engine
// calibrates a few of them in turn. A selected link stays in the trigger until the engine takes
// it up, is out while under calibration, and comes back with the same settings.
int wait_in[MAX_LINKS];  // polls that saw the link waiting and in the used-link map
int wait_out[MAX_LINKS];  // polls that saw the link under calibration and out of the map
int wait_back[MAX_LINKS];  // polls that saw the link back in the map after the engine left it

// Polls once per crossing until BUSY clears. The used-link map of the last TX frame belongs to
// an admission sample taken before the read, so a link that still waits at the read waited then.
// CAL_STATUS keeps naming a link after the engine has left it until the next one is taken up, so
// a link under calibration is judged only in write-side steps 1 to 7, and a link the engine has
// left only five crossings after the read that names the next link. LNK_STATUS of the link named
// is read in every poll, because the model bounds the end of its calibration by ADMITTED.
task wait_watch(input linkset_t links, input string where);
  logic [31:0] status;
  logic [31:0] data;
  longint left_edge[MAX_LINKS];
  longint limit;
  int current;
  int link;
  int step;
  current = -1;
  for (int l = 0; l < nl; l++) left_edge[l] = -1;
  limit = eng_start_edge + (eng_bound_xings(links) + 50) * CYC;
  forever begin
    reg_read(REG_CAL_STATUS, status);
    if (!status[0] || sys_edge > limit) break;
    eng_busy_edge = sys_edge;
    link = int'(status[14:8]);
    step = int'(status[19:16]);

    // CAL_STATUS names the last link of the run before until the engine takes up its first one
    if (link < nl && links[link]) begin
      if (link < current) tb_error($sformatf("%s: CAL_STATUS names link %0d after link %0d", where, link, current));
      else current = link;
    end
    for (int l = 0; l < nl; l++) if (links[l] && l < current && left_edge[l] < 0) left_edge[l] = sys_edge;
    if (current >= 0) read_status(current, data);

    for (int l = 0; l < nl; l++) begin
      if (!links[l]) continue;
      if (l > current) begin
        if (tx_last_map[l]) wait_in[l]++;
        else tb_error($sformatf("%s: link %0d waits for the engine but is not in the used-link map", where, l));
      end else if (l == current && step >= 1 && step <= 7) begin
        if (data[ST_ADMITTED]) tb_error($sformatf("%s: link %0d under calibration reads ADMITTED", where, l));
        if (!tx_last_map[l]) wait_out[l]++;
        else tb_error($sformatf("%s: link %0d under calibration in step %0d is in the used-link map", where, l, step));
      end else if (l < current && sys_edge >= left_edge[l] + 5 * CYC) begin
        if (tx_last_map[l]) wait_back[l]++;
        else tb_error($sformatf("%s: link %0d left by the engine is not back in the used-link map", where, l));
      end
    end
    wait_xings(1);
  end
  eng_wait(links, where);

  // the last link is judged once the run is over
  wait_xings(5);
  for (int l = 0; l < nl; l++) begin
    if (!links[l]) continue;
    if (l >= current && tx_last_map[l]) wait_back[l]++;
    else if (l >= current) tb_error($sformatf("%s: link %0d not back in the used-link map after the run", where, l));
  end
endtask

// One run over the selected links with every link on hand settings first. The first selected link
// may be taken up before the first poll, so only the others must be seen waiting. Links of an
// earlier run keep the result DONE.
task wait_run(input linkset_t selected, input linkset_t earlier, input int mode, input string where);
  logic [31:0] data;
  int target;
  int first;
  target = (mode == 0) ? eng_common_age : eng_target(all_links());
  checks_off();
  eng_hand_config(all_links(), mode, target);
  for (int l = 0; l < nl; l++) begin
    wait_in[l] = 0;
    wait_out[l] = 0;
    wait_back[l] = 0;
  end
  log_point(where);
  log_check(1'b1);
  wait_xings(2);
  eng_start(selected, mode);
  wait_watch(selected, where);
  eng_check(selected, mode, target, where);
  eng_check_untouched(all_links() & ~selected & ~earlier, where);
  for (int l = 0; l < nl; l++) begin
    if (!earlier[l]) continue;
    reg_read(REG_CAL_RESULT + 16'(4 * l), data);
    if (data[2:0] != 3'(RES_DONE))
      tb_error($sformatf("%s: link %0d of the run before: CAL_RESULT %s", where, l, res_name(int'(data[2:0]))));
  end
  run_checked(10);

  first = -1;
  for (int l = nl - 1; l >= 0; l--) if (selected[l]) first = l;
  for (int l = 0; l < nl; l++) begin
    if (!selected[l]) continue;
    $display("caleng: %s: link %0d %s phase %0d in the map in %0d polls while waiting, out in %0d while under calibration, back in %0d",
             where, l, link_kind(l), lk_phase[l], wait_in[l], wait_out[l], wait_back[l]);
    if ((l != first && wait_in[l] == 0) || wait_out[l] == 0 || wait_back[l] == 0)
      tb_error($sformatf("%s: link %0d not seen in every state", where, l));
    if (!tx_last_map[l]) tb_error($sformatf("%s: link %0d not in the used-link map after the run", where, l));
  end
endtask

task test_cal_wait();
  linkset_t first_run;
  linkset_t second_run;
  int picks[$];

  // CAL_STATUS names link 0 after reset, so no run starts with it
  if (nl > 32) picks = '{6, 47, 77, 100};
  else picks = '{2, 10, 19};
  first_run = link_set(picks);
  if (nl > 32) picks = '{20, 35, 64, 103};
  else picks = '{5, 13, 23};
  second_run = link_set(picks);
  // off the word edges and the pulse path budget after them, where the hand settings cannot
  // tell which edge takes the pulse
  random_phases(1'b1);
  for (int l = 0; l < nl; l++) if (pulse_edge_open(l)) lk_phase[l] += 2;
  bring_up(16, 0, 0, 0, 1'b0);
  log_check(1'b0);
  eng_set_labels(all_links(), eng_common_age);
  $display("caleng: minimum latency over %s, target mode over %s", cal_sel_words(first_run),
           cal_sel_words(second_run));

  wait_run(first_run, '0, 0, "waiting links, minimum latency");
  wait_run(second_run, first_run, 1, "waiting links, target");
endtask
