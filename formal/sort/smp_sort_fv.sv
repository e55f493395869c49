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
  localparam int PAYLOAD_W = REC_W - KEY_W;
  localparam int FIELD_W = PT_W + PAYLOAD_W;  // what a candidate carries besides its index
  localparam int PAIR0_PHASE = 7;  // slices 0 and 1 leave the pair merge
  localparam int PAIR1_PHASE = 9;  // slices 2 and 3 leave the pair merge

  typedef logic [REC_W-1:0] rec_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [NCAND*FIELD_W-1:0] set_t;

  // TIMING
  // Reset in cycle 0, strobe of crossing 0 in cycle 1. The output is checked
  // from crossing 1 on.
  logic fv_started = 1'b0;
  logic [3:0] fv_phase = 4'd0;
  logic fv_armed = 1'b0;

  always_ff @(posedge clk_sys) begin
    fv_started <= 1'b1;
    if (fv_started) fv_phase <= (fv_phase == 4'(XING - 1)) ? 4'd0 : fv_phase + 4'd1;
    if (fv_started && fv_phase == 4'(XING - 1)) fv_armed <= 1'b1;
  end

  // CANDIDATES
  // A new set in every crossing and noise on the input outside the slice
  // cycles. Candidate c carries index c, so keys are unique as the decoder
  // makes them. Free pT codes still let any subset of the candidates outrank
  // the rest. Only pT and payload are kept, so a stored set keeps unique keys
  // in every state.
  logic [KPS*FIELD_W-1:0] fv_field;
  logic [  KPS*REC_W-1:0] fv_noise_rec;

  smp_sort_fv_free u_free (
      .fv_field    (fv_field),
      .fv_noise_rec(fv_noise_rec)
  );

  function automatic rec_t make_rec(logic [FIELD_W-1:0] field, int c);
    if (field[FIELD_W-1-:PT_W] == '0) return '0;
    return {field[FIELD_W-1-:PT_W], ~IDX_W'(c), field[PAYLOAD_W-1:0]};
  endfunction

  function automatic rec_t cand(set_t set, int c);
    return make_rec(set[c*FIELD_W+:FIELD_W], c);
  endfunction

  function automatic key_t key_of(rec_t rec);
    return rec[REC_W-1-:KEY_W];
  endfunction

  logic [KPS*REC_W-1:0] dec_slice_rec_q;
  logic [3:0] fv_slice_at;  // slice on the input, NUM_SLICES for none

  always_comb begin
    fv_slice_at = 4'(NUM_SLICES);
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (fv_phase == 4'(2 + k)) fv_slice_at = 4'(k);
    end
    dec_slice_rec_q = fv_noise_rec;
    if (fv_slice_at < 4'(NUM_SLICES)) begin
      for (int j = 0; j < KPS; j++) begin
        dec_slice_rec_q[j*REC_W+:REC_W] =
            make_rec(fv_field[j*FIELD_W+:FIELD_W], int'(fv_slice_at) * KPS + j);
      end
    end
  end

  // Sets kept: the crossing being sliced, its copy taken with slices 0 and
  // 1 into the pair hold register, and its copy taken into the final
  // register.
  set_t fv_set_q;
  set_t fv_held_set_q;
  set_t fv_top_set_q;

  always_ff @(posedge clk_sys) begin
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (fv_slice_at == 4'(k)) fv_set_q[k*KPS*FIELD_W+:KPS*FIELD_W] <= fv_field;
    end
    if (fv_phase == 4'(PAIR0_PHASE)) fv_held_set_q <= fv_set_q;
    if (fv_phase == 4'(XING - 1)) fv_top_set_q <= fv_set_q;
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
  // the candidates of a set in a mask: keys do not rise, no non-zero key
  // repeats, every record is empty or one of the candidates, and no
  // candidate left out ranks above the last record.
  function automatic logic [3:0] selection(logic [NOUT*REC_W-1:0] list, set_t set,
                                           logic [NCAND-1:0] mask);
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
        if (mask[c] && cand(set, c) == out_rec[i]) found = 1'b1;
      end
      if (!found) drawn = 1'b0;
    end

    complete = 1'b1;
    for (int c = 0; c < NCAND; c++) begin
      found = 1'b0;
      for (int i = 0; i < NOUT; i++) begin
        if (out_rec[i] == cand(set, c)) found = 1'b1;
      end
      if (mask[c] && !found && key_of(cand(set, c)) > key_of(out_rec[NOUT-1])) complete = 1'b0;
    end

    return {sorted, distinct, drawn, complete};
  endfunction

  // NETWORK BOUNDARIES
  // Phases follow the schedule of this instance: slice k leaves the slice
  // network in phase 5 + k, the merged pairs leave in phases 7 and 9, the
  // pair hold register loads at the end of phase 7 and the final register
  // at the end of phase 10.
  localparam logic [NCAND-1:0] SLICE_MASK = {KPS{1'b1}};
  localparam logic [NCAND-1:0] PAIR_MASK = {2 * KPS{1'b1}};

  logic [3:0] fv_slice_sel[NUM_SLICES];
  logic [3:0] fv_pair_sel[2];
  logic [3:0] fv_held_sel;
  logic [3:0] fv_top_sel;
  logic fv_slice_ok;
  logic fv_pair_ok;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    assign fv_slice_sel[k] = selection(u_dut.srt_slice_rec, fv_set_q, SLICE_MASK << (k * KPS));
  end
  for (genvar k = 0; k < 2; k++) begin : g_pair
    assign fv_pair_sel[k] = selection(u_dut.srt_pair_rec, fv_set_q, PAIR_MASK << (k * 2 * KPS));
  end
  assign fv_held_sel = selection(u_dut.srt_pair_rec_q, fv_held_set_q, PAIR_MASK);
  assign fv_top_sel  = selection(srt_top_rec_q, fv_top_set_q, {NCAND{1'b1}});

  always_comb begin
    fv_slice_ok = 1'b1;
    for (int k = 0; k < NUM_SLICES; k++) begin
      if (fv_phase == 4'(5 + k) && fv_slice_sel[k] != 4'hf) fv_slice_ok = 1'b0;
    end
    fv_pair_ok = 1'b1;
    if (fv_phase == 4'(PAIR0_PHASE) && fv_pair_sel[0] != 4'hf) fv_pair_ok = 1'b0;
    if (fv_phase == 4'(PAIR1_PHASE) && fv_pair_sel[1] != 4'hf) fv_pair_ok = 1'b0;
  end

  // The pair hold register keeps slices 0 and 1 from its first load on.
  wire fv_held_valid = fv_armed || fv_phase > 4'(PAIR0_PHASE);

  // The copy for the hold register equals slices 0 and 1 of the set being
  // sliced until the next slice 0.
  localparam logic [NCAND*FIELD_W-1:0] LOW_FIELDS = {2 * KPS * FIELD_W{1'b1}};
  wire fv_held_set_same = ((fv_held_set_q ^ fv_set_q) & LOW_FIELDS) == '0;
  wire fv_set_open = fv_phase > 4'd2 && fv_phase <= 4'(PAIR0_PHASE);

  // The final register changes only in the first cycle of a crossing's result.
  logic [NOUT*REC_W-1:0] fv_top_prev_q;
  always_ff @(posedge clk_sys) fv_top_prev_q <= srt_top_rec_q;
  wire fv_top_held = (srt_top_rec_q == fv_top_prev_q);

  // HELPER INVARIANTS
  // With these the properties are inductive at depth 4: every register of
  // the path is set by the inputs of the last four cycles or checked where
  // a network hands over.
  a_phase :
  assert property (@(posedge clk_sys) fv_phase < 4'(XING));
  a_reset :
  assert property (@(posedge clk_sys) fv_started || (fv_phase == 4'd0 && !fv_armed));
  a_held_set :
  assert property (@(posedge clk_sys) !fv_held_valid || fv_set_open || fv_held_set_same);
  a_pair_load :
  assert property (@(posedge clk_sys) u_dut.srt_pair_load_q == (fv_phase == 4'(PAIR0_PHASE)));
  a_top_load :
  assert property (@(posedge clk_sys) u_dut.srt_top_load_q == (fv_phase == 4'(XING - 1)));
  a_slice :
  assert property (@(posedge clk_sys) !fv_started || fv_slice_ok);
  a_pair :
  assert property (@(posedge clk_sys) !fv_started || fv_pair_ok);
  a_held :
  assert property (@(posedge clk_sys) !fv_held_valid || fv_held_sel == 4'hf);

  // PROPERTIES
  a_hold :
  assert property (@(posedge clk_sys) !fv_armed || fv_phase == 4'd0 || fv_top_held);
  a_sorted :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[3]);
  a_unique :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[2]);
  a_drawn :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[1]);
  a_complete :
  assert property (@(posedge clk_sys) !fv_armed || fv_top_sel[0]);

  // REACHABILITY
  logic [NOUT-1:0] fv_top_full;
  for (genvar i = 0; i < NOUT; i++) begin : g_full
    assign fv_top_full[i] = srt_top_rec_q[i*REC_W+:REC_W] != '0;
  end

  c_full :
  cover property (@(posedge clk_sys) fv_armed && fv_phase == 4'd0 && &fv_top_full);

endmodule
