module smp_sort_fv (
    input logic clk_sys
);

  localparam int NUM_SLICES = 4;
  localparam int KPS = 6;
  localparam int NOUT = 4;
  localparam int IDX_W = 5;
  localparam int REC_W = 16 + IDX_W;
  localparam int KEY_W = 4 + IDX_W;
  localparam int PT_W = 4;
  localparam int NCAND = NUM_SLICES * KPS;
  localparam int XING = 11;
  // 2 cycles to slice 0, 3 more slices, 6 slice levels and 6 merge levels at two per cycle
  localparam int TX_START = 2 + 3 + 6 / 2 + 6 / 2;
  localparam int CYCLE_W = 6;

  typedef logic [REC_W-1:0] rec_t;
  typedef logic [KEY_W-1:0] key_t;

  // CANDIDATES
  // One set held for every crossing, and noise on the input outside the
  // slice cycles. Candidate c carries index c, so keys are unique as the
  // decoder makes them. Free pT codes still let any subset of the candidates
  // outrank the rest.
  localparam int PAYLOAD_W = REC_W - KEY_W;

  logic [NCAND*PT_W-1:0] fv_pt;
  logic [NCAND*PAYLOAD_W-1:0] fv_payload;
  logic [KPS*REC_W-1:0] fv_noise_rec;
  logic [NCAND*REC_W-1:0] fv_cand_rec;

  smp_sort_fv_free u_free (
      .fv_pt       (fv_pt),
      .fv_payload  (fv_payload),
      .fv_noise_rec(fv_noise_rec)
  );

  always_comb begin
    for (int c = 0; c < NCAND; c++) begin
      fv_cand_rec[c*REC_W+:REC_W] = '0;
      if (fv_pt[c*PT_W+:PT_W] != '0) begin
        fv_cand_rec[c*REC_W+:REC_W] = {
          fv_pt[c*PT_W+:PT_W], ~IDX_W'(c), fv_payload[c*PAYLOAD_W+:PAYLOAD_W]
        };
      end
    end
  end

  function automatic rec_t cand(int c);
    return fv_cand_rec[c*REC_W+:REC_W];
  endfunction

  function automatic key_t key_of(rec_t rec);
    return rec[REC_W-1-:KEY_W];
  endfunction

  // TIMING
  // Reset in cycle 0, strobe of crossing 0 in cycle 1.
  logic fv_started = 1'b0;
  logic [3:0] fv_phase = 4'd0;
  logic [CYCLE_W-1:0] fv_cycle = '0;

  always_ff @(posedge clk_sys) begin
    fv_started <= 1'b1;
    if (fv_started) fv_phase <= (fv_phase == 4'(XING - 1)) ? 4'd0 : fv_phase + 4'd1;
    if (fv_cycle != '1) fv_cycle <= fv_cycle + 1'b1;
  end

  wire fv_armed = fv_cycle >= CYCLE_W'(1 + TX_START);

  logic [KPS*REC_W-1:0] dec_slice_rec_q;
  always_comb begin
    dec_slice_rec_q = fv_noise_rec;
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (fv_phase == 4'(2 + k)) dec_slice_rec_q = fv_cand_rec[k*KPS*REC_W+:KPS*REC_W];
    end
  end

  // DESIGN
  logic [NOUT*REC_W-1:0] srt_top_rec_q;

  smp_sort #(
      .KPS  (KPS),
      .NOUT (NOUT),
      .REC_W(REC_W),
      .KEY_W(KEY_W)
  ) u_dut (
      .clk_sys        (clk_sys),
      .rst_sys_n      (fv_started),
      .tim_phase      (fv_phase),
      .dec_slice_rec_q(dec_slice_rec_q),
      .srt_top_rec_q  (srt_top_rec_q)
  );

  // SELECTION CHECK
  // Bits {sorted, unique, drawn, complete} of a list of NOUT records against
  // the candidates in a mask: keys do not rise, no non-zero key repeats, every
  // record is empty or one of the candidates, and no candidate left out ranks
  // above the last record.
  function automatic logic [3:0] selection(logic [NOUT*REC_W-1:0] list, logic [NCAND-1:0] mask);
    rec_t out_rec  [NOUT];
    logic sorted;
    logic distinct;
    logic drawn;
    logic complete;
    logic found;

    for (int i = 0; i < NOUT; i++) out_rec[i] = list[i*REC_W+:REC_W];

    sorted = 1'b1;
    for (int i = 0; i + 1 < NOUT; i++) begin
      if (key_of(out_rec[i]) < key_of(out_rec[i+1])) sorted = 1'b0;
    end

    distinct = 1'b1;
    for (int i = 0; i < NOUT; i++) begin
      for (int j = i + 1; j < NOUT; j++) begin
        if (key_of(out_rec[i]) != '0 && key_of(out_rec[i]) == key_of(out_rec[j])) distinct = 1'b0;
      end
    end

    drawn = 1'b1;
    for (int i = 0; i < NOUT; i++) begin
      found = (out_rec[i] == '0);
      for (int c = 0; c < NCAND; c++) begin
        if (mask[c] && cand(c) == out_rec[i]) found = 1'b1;
      end
      if (!found) drawn = 1'b0;
    end

    complete = 1'b1;
    for (int c = 0; c < NCAND; c++) begin
      found = 1'b0;
      for (int i = 0; i < NOUT; i++) begin
        if (out_rec[i] == cand(c)) found = 1'b1;
      end
      if (mask[c] && !found && key_of(cand(c)) > key_of(out_rec[NOUT-1])) complete = 1'b0;
    end

    return {sorted, distinct, drawn, complete};
  endfunction

  localparam logic [NCAND-1:0] SLICE_MASK = {KPS{1'b1}};

  // LEMMAS AT THE NETWORK BOUNDARIES
  // Each network output is also checked when it holds its crossing's data.
  // Without these checks abc bmc3 did not finish the first checked frame of
  // the final output in 13 minutes. Phases follow the schedule of this
  // instance: slice k leaves the slice network in phase 5 + k, and the merged
  // pairs leave in phases 7 and 9.
  logic [3:0] fv_slice_sel[NUM_SLICES];
  logic [3:0] fv_pair_sel[2];
  logic [3:0] fv_top_sel;
  logic fv_slice_ok;
  logic fv_pair_ok;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    assign fv_slice_sel[k] = selection(u_dut.srt_slice_rec, SLICE_MASK << (k * KPS));
  end
  for (genvar k = 0; k < 2; k++) begin : g_pair
    assign fv_pair_sel[k] = selection(u_dut.srt_pair_rec, {2 * KPS{1'b1}} << (k * 2 * KPS));
  end
  assign fv_top_sel = selection(srt_top_rec_q, {NCAND{1'b1}});

  always_comb begin
    fv_slice_ok = 1'b1;
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (fv_phase == 4'(5 + k) && fv_slice_sel[k] != 4'hf) fv_slice_ok = 1'b0;
    end
    fv_pair_ok = 1'b1;
    if (fv_phase == 4'd7 && fv_pair_sel[0] != 4'hf) fv_pair_ok = 1'b0;
    if (fv_phase == 4'd9 && fv_pair_sel[1] != 4'hf) fv_pair_ok = 1'b0;
  end

  // The final register changes only in the first cycle of a crossing's result.
  logic [NOUT*REC_W-1:0] fv_top_prev_q;
  always_ff @(posedge clk_sys) fv_top_prev_q <= srt_top_rec_q;
  wire fv_top_held = (srt_top_rec_q == fv_top_prev_q);

  // PROPERTIES
  a_phase :
  assert property (@(posedge clk_sys) fv_phase < 4'(XING));
  a_hold :
  assert property (@(posedge clk_sys) !fv_armed || fv_phase == 4'd0 || fv_top_held);
  a_slice :
  assert property (@(posedge clk_sys) !fv_started || fv_slice_ok);
  a_pair :
  assert property (@(posedge clk_sys) !fv_started || fv_pair_ok);
  a_sorted :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[3]);
  a_unique :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[2]);
  a_drawn :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[1]);
  a_complete :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[0]);

endmodule
