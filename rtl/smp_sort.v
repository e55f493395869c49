// Selection of the NOUT highest candidate records of a crossing, four slices per crossing.
module smp_sort #(
    parameter integer KPS = 88,  // keys per slice
    parameter integer NOUT = 16,  // power of two
    parameter integer REC_W = 25,
    parameter integer KEY_W = 13,
    parameter integer SLICE_START = 1  // cycle in which the keys of slice 0 are formed
) (
    input clk_sys,
    input rst_sys_n,
    input [3:0] tim_phase,
    input [KPS*REC_W-1:0] dec_slice_rec_q,
    output reg [NOUT*REC_W-1:0] srt_top_rec_q
);

  `include "smp_defs.vh"

  // NETWORK SHAPE
  // Thesis networks for 16 outputs and up to 88 keys per slice (S-networks of
  // 22 keys, then 16+16 merges), Batcher's merge exchange for other sizes.
  // Keys of valid records are unique and an empty record is all zero, so
  // equal keys only ever meet as two empty records.
  localparam integer TABLES = ((NOUT == 16) && (KPS <= 88)) ? 1 : 0;
  localparam integer SNET_LEVELS = 12;
  localparam integer NUM_SNET = (KPS > 44) ? 4 : (KPS > 22) ? 2 : 1;
  localparam integer SNET_MERGES = $clog2(NUM_SNET);
  localparam integer SLICE_LINES = (TABLES != 0) ? 22 * NUM_SNET : (KPS > NOUT) ? KPS : NOUT;
  localparam integer MX_DEPTH = $clog2(SLICE_LINES);
  localparam integer MERGE_LEVELS = $clog2(NOUT) + 1;
  localparam integer SLICE_LEVELS = (TABLES != 0) ? SNET_LEVELS + MERGE_LEVELS * SNET_MERGES :
      MX_DEPTH * (MX_DEPTH + 1) / 2;

  // SCHEDULE
  // Slice k enters in cycle SLICE_START + 1 + k. The first merge takes slices
  // 0 and 1 two cycles before slices 2 and 3, and its result for 0 and 1 is
  // held until the second pair arrives.
  localparam integer PAIR_CYCLE = SLICE_START + 2 + (SLICE_LEVELS + MERGE_LEVELS) / 2;  // hold loads
  localparam integer TOP_CYCLE = SLICE_START + 4 + (SLICE_LEVELS + 2 * MERGE_LEVELS - 1) / 2;
  localparam integer PAIR_LOAD_PHASE = (PAIR_CYCLE + SMP_CYC_PER_XING - 1) % SMP_CYC_PER_XING;
  localparam integer TOP_LOAD_PHASE = (TOP_CYCLE + SMP_CYC_PER_XING - 1) % SMP_CYC_PER_XING;

  wire [NOUT*REC_W-1:0] srt_slice_rec;  // sorted slice, one per cycle
  reg  [NOUT*REC_W-1:0] srt_prev_rec_q;  // previous slice
  wire [NOUT*REC_W-1:0] srt_pair_rec;  // merged slice pair
  reg  [NOUT*REC_W-1:0] srt_pair_rec_q;  // slices 0 and 1, held
  wire [NOUT*REC_W-1:0] srt_final_rec;
  reg                   srt_pair_load_q;
  reg                   srt_top_load_q;

  // LOAD ENABLES
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      srt_pair_load_q <= 1'b0;
      srt_top_load_q  <= 1'b0;
    end else begin
      srt_pair_load_q <= (tim_phase == PAIR_LOAD_PHASE[3:0]);
      srt_top_load_q  <= (tim_phase == TOP_LOAD_PHASE[3:0]);
    end
  end

  // SLICE NETWORK
  smp_sort_net #(
      .MERGE  (0),
      .TABLES (TABLES),
      .LINES  (SLICE_LINES),
      .KEYS_IN(KPS),
      .NOUT   (NOUT),
      .LEVELS (SLICE_LEVELS),
      .FIRST  (0),
      .OUT_REG(1),
      .REC_W  (REC_W),
      .KEY_W  (KEY_W)
  ) u_slice_net (
      .clk_sys    (clk_sys),
      .srt_in_rec (dec_slice_rec_q),
      .srt_out_rec(srt_slice_rec)
  );

  always @(posedge clk_sys) srt_prev_rec_q <= srt_slice_rec;

  // MERGE TREE
  // One merge serves both slice pairs, two cycles apart.
  smp_sort_net #(
      .MERGE  (1),
      .TABLES (1),
      .LINES  (2 * NOUT),
      .KEYS_IN(2 * NOUT),
      .NOUT   (NOUT),
      .LEVELS (MERGE_LEVELS),
      .FIRST  (SLICE_LEVELS),
      .OUT_REG(1),
      .REC_W  (REC_W),
      .KEY_W  (KEY_W)
  ) u_pair_net (
      .clk_sys    (clk_sys),
      .srt_in_rec ({srt_slice_rec, srt_prev_rec_q}),
      .srt_out_rec(srt_pair_rec)
  );

  always @(posedge clk_sys) begin
    if (srt_pair_load_q) srt_pair_rec_q <= srt_pair_rec;
  end

  smp_sort_net #(
      .MERGE  (1),
      .TABLES (1),
      .LINES  (2 * NOUT),
      .KEYS_IN(2 * NOUT),
      .NOUT   (NOUT),
      .LEVELS (MERGE_LEVELS),
      .FIRST  (SLICE_LEVELS + MERGE_LEVELS),
      .OUT_REG(0),
      .REC_W  (REC_W),
      .KEY_W  (KEY_W)
  ) u_final_net (
      .clk_sys    (clk_sys),
      .srt_in_rec ({srt_pair_rec, srt_pair_rec_q}),
      .srt_out_rec(srt_final_rec)
  );

  // FINAL MERGE REGISTER
  // Loaded once per crossing and read by the output formatter for 11 cycles.
  always @(posedge clk_sys) begin
    if (srt_top_load_q) srt_top_rec_q <= srt_final_rec;
  end

endmodule
