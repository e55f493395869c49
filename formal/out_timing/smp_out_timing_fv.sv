module smp_out_timing_fv #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16,
    parameter int SCHEDULE = 0  // 1 drives the timing inputs as the timing unit does
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_run,
    input logic tim_strobe,
    input logic [3:0] tim_phase,
    input logic [11:0] tim_bc_a,
    input logic [11:0] tim_bc_b,
    input logic [11:0] cfg_trig_age_a,
    input logic [11:0] cfg_trig_age_b,
    input logic [11:0] cfg_orbit_len_a,
    input logic [11:0] cfg_orbit_len_b,
    input logic [16*26-1:0] srt_top_rec_a,  // wide enough for both builds (SMP_REC_W 26 large, 24 small)
    input logic [16*26-1:0] srt_top_rec_b,
    input logic [44:0] mlt_count_a,
    input logic [44:0] mlt_count_b,
    input logic [103:0] dec_used_a,
    input logic [103:0] dec_used_b,
    input logic [1:0] xch_used_a,
    input logic [1:0] xch_used_b,
    input logic spy_playback_a,
    input logic spy_playback_b
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam int TX_START = SMP_TX_START;
  localparam int FIRST_XING = TX_START / SMP_CYC_PER_XING;  // strobes before the first frame's
  localparam logic [3:0] WORD0_PHASE = 4'(TX_START % SMP_CYC_PER_XING);

  logic [63:0] tx0_data_a;
  logic [63:0] tx1_data_a;
  logic [63:0] tx0_data_b;
  logic [63:0] tx1_data_b;
  logic tx0_sof_a;
  logic tx1_sof_a;
  logic tx0_sof_b;
  logic tx1_sof_b;

  smp_out_fmt #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_fmt_a (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .tim_run      (tim_run),
      .tim_strobe   (tim_strobe),
      .tim_phase    (tim_phase),
      .tim_bc       (tim_bc_a),
      .cfg_trig_age (cfg_trig_age_a),
      .cfg_orbit_len(cfg_orbit_len_a),
      .srt_top_rec_q(srt_top_rec_a[16*SMP_REC_W-1:0]),
      .mlt_count_q  (mlt_count_a),
      .dec_used_q   (dec_used_a[SMP_NL-1:0]),
      .xch_used     (xch_used_a),
      .spy_playback (spy_playback_a),
      .tx0_data     (tx0_data_a),
      .tx0_sof      (tx0_sof_a),
      .tx1_data     (tx1_data_a),
      .tx1_sof      (tx1_sof_a)
  );

  smp_out_fmt #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_fmt_b (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .tim_run      (tim_run),
      .tim_strobe   (tim_strobe),
      .tim_phase    (tim_phase),
      .tim_bc       (tim_bc_b),
      .cfg_trig_age (cfg_trig_age_b),
      .cfg_orbit_len(cfg_orbit_len_b),
      .srt_top_rec_q(srt_top_rec_b[16*SMP_REC_W-1:0]),
      .mlt_count_q  (mlt_count_b),
      .dec_used_q   (dec_used_b[SMP_NL-1:0]),
      .xch_used     (xch_used_b),
      .spy_playback (spy_playback_b),
      .tx0_data     (tx0_data_b),
      .tx0_sof      (tx0_sof_b),
      .tx1_data     (tx1_data_b),
      .tx1_sof      (tx1_sof_b)
  );

  // START IN RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_sys) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_sys_n);

  // SAME TIMING, ANY DATA
  always_comb begin
    assert (tx0_sof_a == tx0_sof_b);
    assert (tx1_sof_a == tx1_sof_b);
  end

  // STROBE-COUNT SCHEDULE
  // The timing unit is stopped in reset and until its first strobe, then
  // counts phases 0 to 10 for ever. Word 0 of the first frame is due
  // TX_START cycles after the first strobe, so with n strobes seen up to
  // and including the current cycle, the frames have started once n passes
  // FIRST_XING + 1, or reaches it at a phase not before WORD0_PHASE.
  if (SCHEDULE) begin : g_schedule
    logic prev_run_q;
    logic [3:0] prev_phase_q;
    logic [1:0] strobes_q;  // saturating
    logic [2:0] strobes;
    logic started;

    always_ff @(posedge clk_sys or negedge rst_sys_n) begin
      if (!rst_sys_n) begin
        prev_run_q <= 1'b0;
        prev_phase_q <= 4'd0;
        strobes_q <= 2'd0;
      end else begin
        prev_run_q <= tim_run;
        prev_phase_q <= tim_phase;
        if (tim_strobe && strobes_q != 2'd3) strobes_q <= strobes_q + 2'd1;
      end
    end

    assign strobes = {1'b0, strobes_q} + {2'd0, tim_strobe};
    assign started = (int'(strobes) > FIRST_XING + 1) ||
        (int'(strobes) == FIRST_XING + 1 && tim_phase >= WORD0_PHASE);

    always_comb begin
      assume (tim_phase <= 4'd10);
      assume (tim_strobe == (tim_run && tim_phase == 4'd0));
      if (!rst_sys_n || !tim_run) assume (tim_phase == 4'd0);
      if (!rst_sys_n) assume (!tim_run);
      if (rst_sys_n && prev_run_q) begin
        assume (tim_run);
        assume (tim_phase == ((prev_phase_q == 4'd10) ? 4'd0 : prev_phase_q + 4'd1));
      end

      assert (tx0_sof_a == (started && tim_phase == WORD0_PHASE));
      assert (tx1_sof_a == tx0_sof_a);
      if (!started) begin
        assert (tx0_data_a == 64'd0);
        assert (tx1_data_a == 64'd0);
      end

      // The assumptions leave the second frame reachable.
      cover (tx0_sof_a && strobes == 3'(FIRST_XING + 2));
    end
  end

endmodule
