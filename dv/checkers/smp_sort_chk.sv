module smp_sort_chk #(
    parameter int KPS = 88,
    parameter int NOUT = 16,
    parameter int REC_W = 25,
    parameter int KEY_W = 13,
    parameter int TOP_CYCLE = 20  // cycle after the strobe in which the final register loads
) (
    input logic                  clk_sys,
    input logic                  rst_sys_n,
    input logic [           3:0] tim_phase,
    input logic [ KPS*REC_W-1:0] dec_slice_rec_q,
    input logic                  srt_top_load_q,
    input logic [NOUT*REC_W-1:0] srt_top_rec_q
);

  localparam int NUM_SLICES = 4;
  localparam int FIRST_SLICE_PHASE = 2;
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
