// Crossing phase, bunch counter, BCR checks and per-link alignment pulses.
module smp_timing #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16
) (
    input clk_sys,
    input rst_sys_n,
    input ttc_bcr,
    input ttc_ecr,
    input ttc_l1a,
    input [3:0] cfg_phase_adj,
    input [11:0] cfg_orbit_len,
    input [11:0] cfg_bc_load,
    input [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_req,
    output tim_run,
    output [3:0] tim_phase,
    output tim_strobe,
    output tim_last,
    output [11:0] tim_bc,
    output tim_bcr_xing,
    output tim_tick,
    output tim_status_valid,
    output [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_pulse,
    output [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_start,
    output [NUM_BARREL+NUM_ENDCAP-1:0] tim_align_pend,
    output tim_bcr_phase_err,
    output tim_bcr_orbit_err,
    output tim_ecr,
    output tim_l1a
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam [3:0] PHASE_LAST = SMP_PHASE_LAST[3:0];
  localparam [3:0] PHASE_PULSE_END = SMP_PULSE_CYCLES[3:0] - 4'd1;

  // PHASE COUNTER
  reg tim_run_r;
  reg [3:0] tim_phase_r;
  reg tim_strobe_r;
  reg tim_last_r;

  wire bcr_first = ttc_bcr & ~tim_run_r;
  wire bcr_later = ttc_bcr & tim_run_r;

  // The first BCR places the strobe PHASE_ADJ + 1 cycles later, so the phase
  // restarts at 11 - PHASE_ADJ and the cycles before the first strobe count
  // up to a regular cycle 10.
  wire [3:0] phase_start = (cfg_phase_adj == 4'd0) ? 4'd0 : 4'd11 - cfg_phase_adj;
  wire first_strobe_now = bcr_first & (cfg_phase_adj == 4'd0);

  reg [3:0] phase_next;
  always @(*) begin
    if (bcr_first) phase_next = phase_start;
    else if (!tim_run_r || tim_last_r) phase_next = 4'd0;
    else phase_next = tim_phase_r + 4'd1;
  end

  wire run_next = tim_run_r | ttc_bcr;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      tim_run_r <= 1'b0;
      tim_phase_r <= 4'd0;
      tim_strobe_r <= 1'b0;
      tim_last_r <= 1'b0;
    end else begin
      tim_run_r <= run_next;
      tim_phase_r <= phase_next;
      tim_strobe_r <= run_next & (phase_next == 4'd0);
      tim_last_r <= run_next & (phase_next == PHASE_LAST);
    end
  end

  // BUNCH COUNTER
  reg [11:0] tim_bc_r;
  reg bc_load_pend_r;  // BCR seen, BC_LOAD is taken at the next strobe edge
  reg tim_bcr_xing_r;
  reg [3:0] bcr_expect_r;  // phase of an in-time BCR, fixed by the first one
  reg [3:0] xing_count_r;
  reg tim_tick_r;  // every second crossing, for the link clock watchdogs

  // The counter leaves any value at or above ORBIT_LEN - 1 for zero, so a
  // shortened orbit never lets it run up to 4095.
  wire bc_wrap = ({1'b0, tim_bc_r} + 13'd1) >= {1'b0, cfg_orbit_len};
  wire [11:0] bc_next = bc_wrap ? 12'd0 : tim_bc_r + 12'd1;
  wire bc_load = bc_load_pend_r | ttc_bcr;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      tim_bc_r <= 12'd0;
      bc_load_pend_r <= 1'b0;
      tim_bcr_xing_r <= 1'b0;
      bcr_expect_r <= 4'd0;
      xing_count_r <= 4'd0;
      tim_tick_r <= 1'b0;
    end else begin
      if (bcr_first) begin
        tim_bc_r <= cfg_bc_load;
        bc_load_pend_r <= ~first_strobe_now;
        tim_bcr_xing_r <= first_strobe_now;
        bcr_expect_r <= PHASE_LAST - cfg_phase_adj;
        xing_count_r <= first_strobe_now ? 4'd0 : 4'hF;
      end else if (tim_last_r) begin
        tim_bc_r <= bc_load ? cfg_bc_load : bc_next;
        bc_load_pend_r <= 1'b0;
        tim_bcr_xing_r <= bc_load;
        xing_count_r <= xing_count_r + 4'd1;
      end else if (bcr_later) begin
        bc_load_pend_r <= 1'b1;
      end

      tim_tick_r <= tim_last_r & ~xing_count_r[0];
    end
  end

  // BCR CHECKS
  reg tim_bcr_phase_err_r;
  reg tim_bcr_orbit_err_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      tim_bcr_phase_err_r <= 1'b0;
      tim_bcr_orbit_err_r <= 1'b0;
    end else begin
      tim_bcr_phase_err_r <= bcr_later & (tim_phase_r != bcr_expect_r);
      tim_bcr_orbit_err_r <= bcr_later & (bc_next != cfg_bc_load);
    end
  end

  // ALIGNMENT PULSES
  // A request is issued at a strobe edge only when it was pending in the cycle
  // 10 before it, because the links load their read pointer from
  // tim_align_start in that cycle. Each link tracks its own busy time after
  // the pulse from its read pointer.
  reg [SMP_NL-1:0] align_pend_r;
  reg [SMP_NL-1:0] align_pulse_r;

  genvar l;
  generate
    for (l = 0; l < SMP_NL; l = l + 1) begin : g_align
      wire issue = tim_last_r & align_pend_r[l];

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          align_pend_r[l]  <= 1'b0;
          align_pulse_r[l] <= 1'b0;
        end else begin
          align_pend_r[l] <= issue ? tim_align_req[l] : align_pend_r[l] | tim_align_req[l];

          if (issue) align_pulse_r[l] <= 1'b1;
          else if (tim_phase_r == PHASE_PULSE_END) align_pulse_r[l] <= 1'b0;
        end
      end

      assign tim_align_start[l] = issue;
    end
  endgenerate

  // LINK STATUS SETTLE
  // The link status synchronizers leave reset with this unit and give a
  // sample of the link from their second edge on. Until then a link reads as
  // in reset, which must not count as a reset event.
  reg [1:0] tim_settle_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      tim_settle_r <= 2'b00;
    end else begin
      tim_settle_r <= {tim_settle_r[0], 1'b1};
    end
  end

  // TTC PASS-THROUGH
  reg tim_ecr_r;
  reg tim_l1a_r;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      tim_ecr_r <= 1'b0;
      tim_l1a_r <= 1'b0;
    end else begin
      tim_ecr_r <= ttc_ecr;
      tim_l1a_r <= ttc_l1a;
    end
  end

  // OUTPUTS
  assign tim_run = tim_run_r;
  assign tim_phase = tim_phase_r;
  assign tim_strobe = tim_strobe_r;
  assign tim_last = tim_last_r;
  assign tim_bc = tim_bc_r;
  assign tim_bcr_xing = tim_bcr_xing_r;
  assign tim_tick = tim_tick_r;
  assign tim_status_valid = tim_settle_r[1];
  assign tim_align_pend = align_pend_r;
  assign tim_align_pulse = align_pulse_r;
  assign tim_bcr_phase_err = tim_bcr_phase_err_r;
  assign tim_bcr_orbit_err = tim_bcr_orbit_err_r;
  assign tim_ecr = tim_ecr_r;
  assign tim_l1a = tim_l1a_r;

endmodule
