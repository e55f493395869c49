`timescale 1ps / 1fs
`include "smp_tb_names.svh"
/* verilator lint_off BLKSEQ */
// Logger of the level-1 ports: TTC pulses, readout beats, busy and the system reset.
module `SMP_TB_ROMON #(
    parameter int CHIP = -1
) (
    input logic        clk_sys,
    input logic        rst_sys_n,
    input logic        ttc_l1a,
    input logic        ttc_ecr,
    input logic [63:0] ro_tdata,
    input logic        ro_tvalid,
    input logic        ro_tready,
    input logic        ro_tlast,
    input logic        busy
);
  import `SMP_TB_PKG::*;

  int fd;
  int level_rst;
  int level_busy;
  longint last_cycle;
  longint beats;
  longint events;

  initial begin
    string dir;
    dir = "build/verif/run";
    void'($value$plusargs("logdir=%s", dir));
    if (CHIP >= 0) dir = $sformatf("%s/chip%0d", dir, CHIP);
    fd = $fopen({dir, "/ro.log"}, "w");
    if (fd == 0) $display("SIM-FAIL: cannot open ro.log in %s", dir);
    level_rst = -1;
    level_busy = -1;
    last_cycle = -1;
    rate_on = $test$plusargs("ro_rate");
    rate_require = $test$plusargs("ro_rate_require");
    rate_reset();
  end

  // TTC pulses are driven at the falling edge and sampled here as the DUT samples them,
  // at the rising edge that ends their cycle.
  always @(posedge clk_sys) begin
    if (sys_edge > 0) begin
      if (ttc_l1a) $fwrite(fd, "l1a %0d\n", sys_edge - 1);
      if (ttc_ecr) $fwrite(fd, "ecr %0d\n", sys_edge - 1);
      if (rate_on && ttc_l1a && rst_sys_n) rate_l1a(sys_edge - 1);
    end
  end

  // Registered outputs and ro_tready are stable at the falling edge. The clock starts
  // low, so the falling edge at time zero is skipped.
  always @(negedge clk_sys) begin
    if (sys_edge > 0) sample();
  end

  function automatic void sample();
    if (int'(rst_sys_n) != level_rst) begin
      level_rst = int'(rst_sys_n);
      $fwrite(fd, "rst %0d %0d\n", sys_edge, level_rst);
    end
    if (int'(busy) != level_busy) begin
      level_busy = int'(busy);
      $fwrite(fd, "busy %0d %0d\n", sys_edge, level_busy);
    end
    if (rst_sys_n && ro_tvalid && ro_tready) begin
      $fwrite(fd, "beat %0d %016h %0d\n", sys_edge, ro_tdata, ro_tlast);
      beats++;
      if (ro_tlast) events++;
    end
    if (rate_on) begin
      if (!rst_sys_n) rate_reset();
      else rate_cycle(sys_edge);
    end
    last_cycle = sys_edge;
  endfunction

  // OFFER RULE OF THE READOUT
  // Checked with +ro_rate. Cycle c must offer a beat when the event holding beat n, the next
  // one, was copied by cycle c - 2, unless c - 2 was a copy cycle of a written record and beat
  // n is a record beat of a written record. A cycle is judged once the windows it depends on are known from the
  // headers, so the judgement may lag the stream.
  bit rate_on;
  bit rate_require;  // fail unless events of every window were measured with ro_tready high
  bit rate_broken;  // bookkeeping lost in this epoch, judging stopped
  longint rate_origin;  // first strobe cycle of the epoch
  longint rate_last_xing;  // crossing of the last L1A taken or refused
  longint rate_beats;  // beats transferred in the epoch
  int rate_event;  // event of the next beat
  int rate_offset;  // beat of that event
  bit rate_offered;  // its header was checked against the earliest cycle
  bit rate_ready_low;  // ro_tready was low since the header of the current event
  int judge_event;
  longint ev_l1a[$];
  longint ev_xing[$];
  longint ev_start[$];  // header beat, valid once the header was seen
  int ev_window[$];  // 0 until the header was seen
  int ev_latency[$];
  longint ev_first[$];
  longint ev_last[$];  // cycle of the last beat, -1 while stored
  longint pend_cycle[$];
  longint pend_count[$];
  bit pend_valid[$];

  // Figures over events sent with ro_tready high from header to last beat
  longint stat_events[4];
  longint stat_beats[4];
  longint stat_cycles[4];
  real stat_lowest[4];
  longint stat_due;
  longint stat_held;
  longint stat_refused;
  longint stat_dropped;

  function automatic int record_beats();
    return (nl > 64) ? 11 : 10;
  endfunction

  function automatic void rate_reset();
    stat_dropped += longint'(pend_cycle.size());
    rate_broken = 1'b0;
    rate_origin = -1;
    rate_last_xing = -1;
    rate_beats = 0;
    rate_event = 0;
    rate_offset = 0;
    rate_offered = 1'b0;
    rate_ready_low = 1'b0;
    judge_event = 0;
    ev_l1a.delete();
    ev_xing.delete();
    ev_start.delete();
    ev_window.delete();
    ev_latency.delete();
    ev_first.delete();
    ev_last.delete();
    pend_cycle.delete();
    pend_count.delete();
    pend_valid.delete();
  endfunction

  function automatic void rate_fail(string text);
    tb_error($sformatf("rate: %s", text));
    rate_broken = 1'b1;
  endfunction

  function automatic void update_origin();
    if (rate_origin < 0 && timing_start >= 0) rate_origin = timing_start + 1 + longint'(ttc_phase);
  endfunction

  function automatic longint crossing_of(longint cycle);
    return (cycle - rate_origin) / CYC;
  endfunction

  // First cycle at which an event of crossing xing with window w counts as copied.
  function automatic longint copied_at(longint xing, int w);
    return rate_origin + (xing + 1) * CYC + longint'(2 * w + 4);
  endfunction

  // L1A sampled in cycle: taken, refused when 8 events are stored, or ignored.
  function automatic void rate_l1a(longint cycle);
    int stored;
    update_origin();
    if (rate_origin < 0 || cycle < rate_origin || crossing_of(cycle) == rate_last_xing) return;
    rate_last_xing = crossing_of(cycle);
    stored = 0;
    for (int k = ev_l1a.size() - 1; k >= 0 && stored < 8; k--) if (ev_last[k] < 0 || ev_last[k] >= cycle) stored++;
    if (stored >= 8) begin
      stat_refused++;
      return;
    end
    ev_l1a.push_back(cycle);
    ev_xing.push_back(crossing_of(cycle));
    ev_start.push_back(-1);
    ev_window.push_back(0);
    ev_latency.push_back(0);
    ev_first.push_back(-1);
    ev_last.push_back(-1);
  endfunction

  function automatic void rate_cycle(longint cycle);
    int window;
    int size;
    real ratio;
    update_origin();
    if (rate_broken) return;
    pend_cycle.push_back(cycle);
    pend_count.push_back(rate_beats);
    pend_valid.push_back(ro_tvalid);

    // a header may not be offered earlier than two cycles after its event is copied
    if (ro_tvalid && rate_offset == 0 && !rate_offered) begin
      if (rate_event >= ev_l1a.size()) begin
        rate_fail($sformatf("beat offered in cycle %0d with no stored event", cycle));
        return;
      end
      window = int'(ro_tdata[37:36]);
      if (window < 1) begin
        rate_fail($sformatf("header in cycle %0d with window 0", cycle));
        return;
      end
      if (cycle < copied_at(ev_xing[rate_event], window) + 2)
        rate_fail($sformatf("header of the L1A in cycle %0d offered in cycle %0d, before cycle %0d", ev_l1a[rate_event],
                            cycle, copied_at(ev_xing[rate_event], window) + 2));
      rate_offered = 1'b1;
    end

    if (rate_offset > 0 && !ro_tready) rate_ready_low = 1'b1;
    if (ro_tvalid && ro_tready) begin
      if (rate_offset == 0) begin
        ev_window[rate_event] = int'(ro_tdata[37:36]);
        ev_latency[rate_event] = int'(ro_tdata[46:40]);
        ev_start[rate_event] = rate_beats;
        ev_first[rate_event] = cycle;
        rate_ready_low = 1'b0;
      end
      size = 1 + ev_window[rate_event] * record_beats();
      rate_beats++;
      rate_offset++;
      if (ro_tlast != (rate_offset == size)) begin
        rate_fail($sformatf("ro_tlast %0d on beat %0d of %0d in cycle %0d", ro_tlast, rate_offset, size, cycle));
        return;
      end
      if (rate_offset == size) begin
        ev_last[rate_event] = cycle;
        window = ev_window[rate_event];
        if (!rate_ready_low) begin
          ratio = real'(size) / real'(cycle - ev_first[rate_event] + 1);
          if (stat_events[window] == 0 || ratio < stat_lowest[window]) stat_lowest[window] = ratio;
          stat_events[window]++;
          stat_beats[window] += longint'(size);
          stat_cycles[window] += cycle - ev_first[rate_event] + 1;
        end
        rate_event++;
        rate_offset = 0;
        rate_offered = 1'b0;
      end
    end

    while (pend_cycle.size() > 0 && rate_judge(pend_cycle[0], pend_count[0], pend_valid[0])) begin
      void'(pend_cycle.pop_front());
      void'(pend_count.pop_front());
      void'(pend_valid.pop_front());
    end
  endfunction

  // Returns 0 while a window needed for the judgement is still unknown.
  function automatic bit rate_judge(longint cycle, longint count, bit valid);
    longint earlier;  // cycle c - 2
    longint xing;
    longint offset;
    int k;
    int j;
    int step;
    bit record;
    k = judge_event;
    while (k < ev_l1a.size() && ev_window[k] != 0 &&
           count >= ev_start[k] + 1 + longint'(ev_window[k] * record_beats()))
      k++;
    judge_event = k;
    if (k >= ev_l1a.size()) return 1'b1;
    earlier = cycle - 2;
    xing = ev_xing[k];
    if (ev_window[k] == 0) begin
      if (earlier < copied_at(xing, 1)) return 1'b1;
      if (earlier < copied_at(xing, 3)) return 1'b0;
      record = 1'b0;
    end else begin
      if (earlier < copied_at(xing, ev_window[k])) return 1'b1;
      offset = count - ev_start[k];
      record = offset > 0 && xing - longint'(ev_latency[k]) + (offset - 1) / longint'(record_beats()) >= 0;
    end

    // A copy cycle of a written record of the event of the previous crossing may hold a record
    // beat back. Whether the record is written is known once that event's header is seen.
    if (record && earlier >= rate_origin) begin
      step = int'((earlier - rate_origin) % CYC);
      j = ev_l1a.size() - 1;
      while (j >= 0 && ev_xing[j] > crossing_of(earlier) - 1) j--;
      if (j >= 0 && ev_xing[j] == crossing_of(earlier) - 1 && step >= 4 && step <= 9) begin
        if (ev_window[j] == 0) return 1'b0;
        if (step <= 2 * ev_window[j] + 3 && ev_xing[j] - longint'(ev_latency[j]) + (longint'(step) - 64'sd4) / 64'sd2 >= 64'sd0) begin
          stat_held++;
          return 1'b1;
        end
      end
    end

    stat_due++;
    if (!valid)
      rate_fail($sformatf("beat %0d of the L1A in cycle %0d due in cycle %0d, not offered", count - ev_start[k],
                          ev_l1a[k], cycle));
    return 1'b1;
  endfunction

  final begin
    $fwrite(fd, "end %0d\n", last_cycle);
    $fclose(fd);
    if (rate_on) begin
      for (int w = 1; w <= 3; w++) begin
        if (stat_events[w] == 0) continue;
        $display("rate: window %0d, %0d events sent with ro_tready high, %0d beats in %0d cycles (%.3f beats per cycle), lowest event %.3f",
                 w, stat_events[w], stat_beats[w], stat_cycles[w], real'(stat_beats[w]) / real'(stat_cycles[w]),
                 stat_lowest[w]);
      end
      $display("rate: %0d cycles with a beat due, all offered unless reported; %0d record beats held by a copy cycle, %0d L1As refused, %0d cycles not judged",
               stat_due, stat_held, stat_refused, stat_dropped + longint'(pend_cycle.size()));
      if (stat_due == 0 || (rate_require && (stat_events[1] == 0 || stat_events[2] == 0 || stat_events[3] == 0)))
        $display("SIM-FAIL: rate check without events of every window");
    end
  end

endmodule
