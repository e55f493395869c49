// Assertions on the timing unit: phase and strobe period, pulse stretch and pending requests.
module smp_timing_chk #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic ttc_bcr,
    input logic ttc_ecr,
    input logic ttc_l1a,
    input logic [3:0] cfg_phase_adj,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_req,
    input logic tim_run,
    input logic [3:0] tim_phase,
    input logic tim_strobe,
    input logic tim_last,
    input logic [11:0] tim_bc,
    input logic tim_bcr_xing,
    input logic tim_tick,
    input logic tim_status_valid,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_pulse,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_start,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_pend,
    input logic tim_bcr_phase_err,
    input logic tim_bcr_orbit_err,
    input logic tim_ecr,
    input logic tim_l1a
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam int XING = 11;
  localparam int ISSUE_LIMIT = 2 * XING;  // cycles from a request to its pulse while running

  // PHASE AND STROBE
  int since_strobe;  // cycles since the last strobe, -1 before the first one
  int since_tick;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      since_strobe <= -1;
      since_tick   <= -1;
    end else begin
      if (tim_strobe) since_strobe <= 1;
      else if (since_strobe >= 0) since_strobe <= since_strobe + 1;
      if (tim_tick) since_tick <= 1;
      else if (since_tick >= 0) since_tick <= since_tick + 1;
    end
  end

  // STATUS SETTLE
  int since_release;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) since_release <= 0;
    else if (since_release < 2) since_release <= since_release + 1;
  end

  a_status_valid :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    tim_status_valid == (since_release >= 2));

  a_stopped :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    !tim_run |-> tim_phase == 4'd0 && !tim_strobe && !tim_last && !tim_bcr_xing && !tim_tick
                 && tim_align_pulse == '0 && tim_align_start == '0);

  a_run_holds :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_run |=> tim_run);

  a_run_needs_bcr :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) !tim_run |=> tim_run == $past(
      ttc_bcr
  ));

  a_phase_range :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_phase <= 4'd10);

  a_strobe_decode :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    tim_strobe == (tim_run && tim_phase == 4'd0) && tim_last == (tim_run && tim_phase == 4'd10));

  a_phase_step :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    tim_run && !tim_last |=> tim_phase == $past(
      tim_phase
  ) + 4'd1);

  a_last_then_strobe :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_last |=> tim_strobe);

  a_strobe_period :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    since_strobe >= 0 |-> tim_strobe == (since_strobe == XING));

  a_first_strobe :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $rose(
      tim_run
  ) |-> tim_phase == ((4'd11 - $past(
      cfg_phase_adj
  )) % 4'd11));

  a_bc_stable :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $past(
      tim_run
  ) && !tim_strobe |-> $stable(
      tim_bc
  ));

  a_xing_stable :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $past(
      tim_run
  ) && !tim_strobe |-> $stable(
      tim_bcr_xing
  ));

  a_tick_in_strobe :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_tick |-> tim_strobe);

  a_tick_period :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    since_tick >= 0 |-> tim_tick == (since_tick == 2 * XING));

  // BCR CHECKS AND PASS-THROUGH
  a_phase_err_cause :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_bcr_phase_err |-> $past(
      ttc_bcr
  ) && $past(
      tim_run
  ));

  a_orbit_err_cause :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) tim_bcr_orbit_err |-> $past(
      ttc_bcr
  ) && $past(
      tim_run
  ));

  a_ecr_pass :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $past(
      rst_sys_n
  ) |-> tim_ecr == $past(
      ttc_ecr
  ));

  a_l1a_pass :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $past(
      rst_sys_n
  ) |-> tim_l1a == $past(
      ttc_l1a
  ));

  // PER-LINK PULSE AND REQUEST
  for (genvar l = 0; l < NL; l++) begin : g_link
    int owed;  // running cycles a request has waited for its pulse, -1 when none

    always_ff @(posedge clk_sys or negedge rst_sys_n) begin
      if (!rst_sys_n) begin
        owed <= -1;
      end else begin
        if (tim_align_start[l]) owed <= tim_align_req[l] ? 0 : -1;
        else if (tim_align_req[l] && owed < 0) owed <= 0;
        else if (owed >= 0 && tim_run) owed <= owed + 1;
      end
    end

    a_pulse_window :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      tim_align_pulse[l] |-> tim_run && tim_phase <= 4'd3);

    a_pulse_stretch :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      tim_align_pulse[l] && tim_phase < 4'd3 |=> tim_align_pulse[l]);

    a_pulse_rise :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $rose(
        tim_align_pulse[l]
    ) |-> tim_strobe && $past(
        tim_align_start[l]
    ));

    a_start_pulse :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      tim_align_start[l] |-> tim_last && tim_align_pend[l] ##1 tim_align_pulse[l]);

    a_pend_after_req :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      tim_align_req[l] |=> tim_align_pend[l]);

    a_pend_rise :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $rose(
        tim_align_pend[l]
    ) |-> $past(
        tim_align_req[l]
    ));

    a_pend_fall :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $fell(
        tim_align_pend[l]
    ) |-> $past(
        tim_align_start[l]
    ));

    a_request_served :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) owed <= ISSUE_LIMIT);
  end

endmodule
