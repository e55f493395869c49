module smp_sort_chk #(
    parameter int KPS = 88,
    parameter int NOUT = 16,
    parameter int REC_W = 25,
    parameter int KEY_W = 13,
    parameter int TOP_CYCLE = 20,  // cycle after the strobe in which the final register loads
    parameter int SLICE_START = 1  // cycle in which the keys of slice 0 are formed
) (
    input logic                  clk_sys,
    input logic                  rst_sys_n,
    input logic [           3:0] tim_phase,
    input logic [ KPS*REC_W-1:0] dec_slice_rec_q,
    input logic                  srt_top_load_q,
    input logic [NOUT*REC_W-1:0] srt_top_rec_q
);

  localparam int NUM_SLICES = 4;
  localparam int FIRST_SLICE_PHASE = SLICE_START + 1;  // slice 0 on the input
  localparam int NCAND = NUM_SLICES * KPS;
  localparam int DEPTH = 4;  // crossings kept, more than the path holds
  localparam int SLOT_W = $clog2(DEPTH);

  typedef logic [REC_W-1:0] rec_t;
  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t key_of(rec_t rec);
    return key_t'(rec >> (REC_W - KEY_W));
  endfunction

  // CAPTURE OF THE SLICES
  rec_t cap_rec[DEPTH][NCAND];
  longint unsigned cap_cycle[DEPTH];
  logic [DEPTH-1:0] cap_full;
  longint unsigned cycle_q;
  logic [SLOT_W-1:0] wr_slot_q;
  int unsigned next_slice_q;  // NUM_SLICES when no crossing is being captured
  logic src_valid_q;  // output holds a crossing captured in full
  logic [SLOT_W-1:0] src_slot_q;
  int unsigned checked_q;  // cycles checked, read by the testbench
  int unsigned failures = 0;  // assertion failures, read by the testbench

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      cycle_q <= 0;
      wr_slot_q <= '0;
      next_slice_q <= NUM_SLICES;
      cap_full <= '0;
      src_valid_q <= 1'b0;
      src_slot_q <= '0;
      checked_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (src_valid_q) checked_q <= checked_q + 1;

      if (tim_phase == 4'(FIRST_SLICE_PHASE)) begin
        wr_slot_q <= wr_slot_q + 1'b1;
        cap_cycle[wr_slot_q+1'b1] <= cycle_q;
        cap_full[wr_slot_q+1'b1] <= 1'b0;
        for (int j = 0; j < KPS; j++) begin
          cap_rec[wr_slot_q+1'b1][j] <= dec_slice_rec_q[j*REC_W+:REC_W];
        end
        next_slice_q <= 1;
      end else if (next_slice_q < NUM_SLICES &&
                   tim_phase == 4'(FIRST_SLICE_PHASE + next_slice_q)) begin
        for (int j = 0; j < KPS; j++) begin
          cap_rec[wr_slot_q][next_slice_q*KPS+j] <= dec_slice_rec_q[j*REC_W+:REC_W];
        end
        if (next_slice_q == NUM_SLICES - 1) cap_full[wr_slot_q] <= 1'b1;
        next_slice_q <= next_slice_q + 1;
      end else begin
        next_slice_q <= NUM_SLICES;
      end

      if (srt_top_load_q) begin
        src_valid_q <= 1'b0;
        for (int s = 0; s < DEPTH; s++) begin
          if (cap_full[s] && cap_cycle[s] + 64'(TOP_CYCLE - FIRST_SLICE_PHASE) == cycle_q) begin
            src_valid_q <= 1'b1;
            src_slot_q  <= SLOT_W'(s);
          end
        end
      end
    end
  end

  // The output changes only in the cycle after a load.
  logic [NOUT*REC_W-1:0] top_prev_q;
  logic load_prev_q;
  wire top_held = (srt_top_rec_q == top_prev_q);

  always_ff @(posedge clk_sys) top_prev_q <= srt_top_rec_q;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) load_prev_q <= 1'b1;
    else load_prev_q <= srt_top_load_q;
  end

  // NETWORK SCHEDULE
  // Same shape rules as smp_sort: slice network levels, pipeline registers
  // every second level of the path, and the merge that serves both pairs.
  localparam int TABLES = ((NOUT == 16) && (KPS <= 88)) ? 1 : 0;
  localparam int NUM_SNET = (KPS > 44) ? 4 : (KPS > 22) ? 2 : 1;
  localparam int SLICE_LINES = (TABLES != 0) ? 22 * NUM_SNET : (KPS > NOUT) ? KPS : NOUT;
  localparam int MX_DEPTH = $clog2(SLICE_LINES);
  localparam int MERGE_LEVELS = $clog2(NOUT) + 1;
  localparam int SLICE_LEVELS = (TABLES != 0) ? 12 + MERGE_LEVELS * $clog2(
      NUM_SNET
  ) : MX_DEPTH * (MX_DEPTH + 1) / 2;
  localparam int SLICE_LAT = SLICE_LEVELS / 2;
  localparam int PAIR_LAT = (SLICE_LEVELS + MERGE_LEVELS) / 2 - SLICE_LEVELS / 2;
  localparam int PAIR_DELAY = SLICE_LAT + PAIR_LAT;  // input of the later slice to the pair output
  localparam int PAIR_CYCLE = FIRST_SLICE_PHASE + 1 + PAIR_DELAY;  // pair of slices 0 and 1 ready
  localparam int HIST = PAIR_DELAY + 2;
  localparam int XING = 11;

  typedef logic [KPS*REC_W-1:0] slice_t;

  // The internal boundaries are read from the bound instance.
  wire [NOUT*REC_W-1:0] slice_rec = smp_sort.srt_slice_rec;
  wire [NOUT*REC_W-1:0] pair_rec = smp_sort.srt_pair_rec;
  wire [NOUT*REC_W-1:0] held_rec = smp_sort.srt_pair_rec_q;
  wire pair_load = smp_sort.srt_pair_load_q;

  // INPUT HISTORY
  // Entry d holds the slice input of d cycles ago and whether it was a
  // slice cycle of a running timing unit.
  slice_t hist_rec[HIST];
  logic [HIST-1:0] hist_slice;
  logic [HIST-1:0] hist_odd;  // slice 1 or 3
  logic [HIST-1:0] hist_low;  // slice 0 or 1
  slice_t held_src[2];  // slices behind the pair hold register
  logic held_valid_q;

  wire in_slice = tim_phase >= 4'(FIRST_SLICE_PHASE) && tim_phase < 4'(FIRST_SLICE_PHASE + NUM_SLICES);
  wire pair_ready = hist_slice[PAIR_DELAY-1] && hist_slice[PAIR_DELAY] && hist_odd[PAIR_DELAY-1];

  always_ff @(posedge clk_sys) begin
    hist_rec[0] <= dec_slice_rec_q;
    for (int d = 1; d < HIST; d++) hist_rec[d] <= hist_rec[d-1];
    if (pair_load) begin
      held_src[0] <= hist_rec[PAIR_DELAY];
      held_src[1] <= hist_rec[PAIR_DELAY-1];
    end
  end

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      hist_slice <= '0;
      hist_odd <= '0;
      hist_low <= '0;
      held_valid_q <= 1'b0;
    end else begin
      hist_slice <= {hist_slice[HIST-2:0], in_slice};
      hist_odd   <= {hist_odd[HIST-2:0], tim_phase[0] != FIRST_SLICE_PHASE[0]};
      hist_low   <= {hist_low[HIST-2:0], tim_phase < 4'(FIRST_SLICE_PHASE + 2)};
      if (pair_load) held_valid_q <= pair_ready && hist_low[PAIR_DELAY-1];
    end
  end

  // Bits {sorted, unique, drawn, complete} of a list against two slices.
  function automatic logic [3:0] selection(logic [NOUT*REC_W-1:0] list, slice_t first,
                                           slice_t second, logic use_second);
    rec_t out_rec  [ NOUT];
    rec_t cand_rec [2*KPS];
    logic sorted;
    logic distinct;
    logic drawn;
    logic complete;
    logic found;

    for (int i = 0; i < NOUT; i++) out_rec[i] = list[i*REC_W+:REC_W];
    for (int j = 0; j < KPS; j++) begin
      cand_rec[j] = first[j*REC_W+:REC_W];
      cand_rec[KPS+j] = use_second ? second[j*REC_W+:REC_W] : '0;
    end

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
      for (int c = 0; c < 2 * KPS; c++) begin
        if (cand_rec[c] == out_rec[i]) found = 1'b1;
      end
      if (!found) drawn = 1'b0;
    end

    complete = 1'b1;
    for (int c = 0; c < 2 * KPS; c++) begin
      if (key_of(cand_rec[c]) > key_of(out_rec[NOUT-1])) begin
        found = 1'b0;
        for (int i = 0; i < NOUT; i++) begin
          if (out_rec[i] == cand_rec[c]) found = 1'b1;
        end
        if (!found) complete = 1'b0;
      end
    end

    return {sorted, distinct, drawn, complete};
  endfunction

  // BOUNDARY CHECKS
  // The slice network output against the slice that entered SLICE_LAT
  // cycles before, the pair merge against slices 0 and 1 or 2 and 3, and
  // the pair hold register against the pair it took.
  logic slice_ok;
  logic pair_ok;
  logic held_ok;

  always_comb begin
    slice_ok = 1'b1;
    pair_ok  = 1'b1;
    held_ok  = 1'b1;
    if (hist_slice[SLICE_LAT-1]) begin
      slice_ok = selection(slice_rec, hist_rec[SLICE_LAT-1], hist_rec[SLICE_LAT-1], 1'b0) == 4'hf;
    end
    if (pair_ready) begin
      pair_ok = selection(pair_rec, hist_rec[PAIR_DELAY], hist_rec[PAIR_DELAY-1], 1'b1) == 4'hf;
    end
    if (held_valid_q) begin
      held_ok = selection(held_rec, held_src[0], held_src[1], 1'b1) == 4'hf;
    end
  end

  // PROPERTIES OF THE HELD OUTPUT
  logic sorted_ok;
  logic unique_ok;
  logic drawn_ok;
  logic complete_ok;

  always_comb begin
    rec_t out_rec [NOUT];
    key_t low_key;
    logic found;

    for (int i = 0; i < NOUT; i++) out_rec[i] = srt_top_rec_q[i*REC_W+:REC_W];
    low_key   = key_of(out_rec[NOUT-1]);

    sorted_ok = 1'b1;
    for (int i = 0; i + 1 < NOUT; i++) begin
      if (key_of(out_rec[i]) < key_of(out_rec[i+1])) sorted_ok = 1'b0;
    end

    unique_ok = 1'b1;
    for (int i = 0; i < NOUT; i++) begin
      for (int j = i + 1; j < NOUT; j++) begin
        if (key_of(out_rec[i]) != '0 && key_of(out_rec[i]) == key_of(out_rec[j])) unique_ok = 1'b0;
      end
    end

    // Every output is the empty record or a record of its crossing.
    drawn_ok = 1'b1;
    for (int i = 0; i < NOUT; i++) begin
      found = (out_rec[i] == '0);
      for (int c = 0; c < NCAND; c++) begin
        if (cap_rec[src_slot_q][c] == out_rec[i]) found = 1'b1;
      end
      if (!found) drawn_ok = 1'b0;
    end

    // No candidate left out ranks above the lowest output.
    complete_ok = 1'b1;
    for (int c = 0; c < NCAND; c++) begin
      if (key_of(cap_rec[src_slot_q][c]) > low_key) begin
        found = 1'b0;
        for (int i = 0; i < NOUT; i++) begin
          if (out_rec[i] == cap_rec[src_slot_q][c]) found = 1'b1;
        end
        if (!found) complete_ok = 1'b0;
      end
    end
  end

  // Boundary checks made, reported at the end of the run
  /* verilator lint_off PROCASSINIT */
  int unsigned slice_checks = 0;
  int unsigned pair_checks = 0;
  int unsigned held_checks = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_sys) begin
    if (rst_sys_n && hist_slice[SLICE_LAT-1]) slice_checks <= slice_checks + 1;
    if (rst_sys_n && pair_ready) pair_checks <= pair_checks + 1;
    if (rst_sys_n && held_valid_q) held_checks <= held_checks + 1;
  end

  final
    $display(
        "smp_sort_chk: %0d slice, %0d pair and %0d hold register checks",
        slice_checks,
        pair_checks,
        held_checks
    );

  // HELPER INVARIANTS OF THE PROOF
  logic past_valid_q;
  logic [3:0] phase_prev_q;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      past_valid_q <= 1'b0;
      phase_prev_q <= 4'd0;
    end else begin
      past_valid_q <= 1'b1;
      phase_prev_q <= tim_phase;
    end
  end

  a_pair_load :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      past_valid_q |-> pair_load == (phase_prev_q == 4'((PAIR_CYCLE + XING - 1) % XING)))
  else begin
    failures++;
    $error("smp_sort_chk: pair hold register loaded outside its cycle");
  end

  a_top_load :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      past_valid_q |-> srt_top_load_q == (phase_prev_q == 4'((TOP_CYCLE + XING - 1) % XING)))
  else begin
    failures++;
    $error("smp_sort_chk: final register loaded outside its cycle");
  end

  a_slice :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) slice_ok)
  else begin
    failures++;
    $error("smp_sort_chk: slice network output is not the selection of its slice");
  end

  a_pair :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) pair_ok)
  else begin
    failures++;
    $error("smp_sort_chk: pair merge output is not the selection of its two slices");
  end

  a_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) held_ok)
  else begin
    failures++;
    $error("smp_sort_chk: pair hold register is not the selection of slices 0 and 1");
  end

  a_hold :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) !load_prev_q |-> top_held)
  else begin
    failures++;
    $error("smp_sort_chk: output changed without a load");
  end

  a_sorted :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) src_valid_q |-> sorted_ok)
  else begin
    failures++;
    $error("smp_sort_chk: outputs not in descending key order");
  end

  a_unique :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) src_valid_q |-> unique_ok)
  else begin
    failures++;
    $error("smp_sort_chk: a non-zero key appears twice among the outputs");
  end

  a_drawn :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) src_valid_q |-> drawn_ok)
  else begin
    failures++;
    $error("smp_sort_chk: an output record is not a record of its crossing");
  end

  a_complete :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) src_valid_q |-> complete_ok)
  else begin
    failures++;
    $error("smp_sort_chk: a rejected candidate outranks the lowest output");
  end

endmodule
