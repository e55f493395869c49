// Candidate decoder and sector mask, presenting one slice of records per cycle.
module smp_cand_dec #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    clk_sys,
    rst_sys_n,
    tim_phase,
    tim_run,
    lnk_rd_cand_b,
    lnk_rd_cand_e,
    lnk_ok,
    lnk_frame_good,
    ovl_veto,
    ovl_not_iso,
    xch_veto,
    xch_not_iso,
    dec_admit_q,
    dec_slice_rec_q,
    dec_slice_rem_q,
    dec_used_q
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam integer KPS = SMP_KPS;
  localparam integer REC_W = SMP_REC_W;
  localparam integer BARREL_KEYS = SMP_CAND_BARREL * SMP_NB_SLICE;  // per slice, ahead of endcap
  localparam [1:0] SLICE_STEP = 2'd1 - SMP_SLICE_START[1:0];  // phase to next slice

  input clk_sys;
  input rst_sys_n;
  input [3:0] tim_phase;
  input tim_run;
  input [32*NUM_BARREL-1:0] lnk_rd_cand_b;
  input [64*NUM_ENDCAP-1:0] lnk_rd_cand_e;
  input [SMP_NL-1:0] lnk_ok;  // up, admitted and not under calibration
  input [SMP_NL-1:0] lnk_frame_good;
  input [SMP_NCAND-1:0] ovl_veto;
  input [SMP_NCAND-1:0] ovl_not_iso;
  input [SMP_XCH_NCAND-1:0] xch_veto;  // edge candidates, from cycle 4
  input [SMP_XCH_NCAND-1:0] xch_not_iso;
  output reg [SMP_NL-1:0] dec_admit_q;
  output [KPS*REC_W-1:0] dec_slice_rec_q;
  output [KPS-1:0] dec_slice_rem_q;  // valid candidate vetoed, beside its record
  output reg [SMP_NL-1:0] dec_used_q;

  `include "smp_slice_map.vh"

  // Barrel words already sit at their candidate index, and endcap words follow.
  wire [16*SMP_NCAND-1:0] dec_cand = {lnk_rd_cand_e, lnk_rd_cand_b};
  wire [SMP_NL-1:0] dec_link_used = dec_admit_q & lnk_frame_good;
  reg [1:0] dec_slice_q;  // slice formed in this cycle

  // SLICE SELECT
  // Slice k is formed in cycle SMP_SLICE_START + k. The select is registered
  // because it fans out to every record bit.
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      dec_slice_q <= 2'd0;
    end else begin
      dec_slice_q <= tim_phase[1:0] + SLICE_STEP;
    end
  end

  // ADMISSION, END OF CYCLE 10
  // Sampled once per crossing, so that the overlap vetoes, all four slices
  // and the used-link map agree when UP changes in mid-crossing.
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      dec_admit_q <= {SMP_NL{1'b0}};
    end else if (tim_run && (tim_phase == SMP_PHASE_LAST[3:0])) begin
      dec_admit_q <= lnk_ok;
    end
  end

  // USED LINKS, CYCLE 1
  always @(posedge clk_sys) begin
    if (tim_run && (tim_phase == 4'd1)) dec_used_q <= dec_link_used;
  end

  // RECORDS
  genvar pos;
  genvar slice;
  generate
    for (pos = 0; pos < KPS; pos = pos + 1) begin : g_pos
      wire [4*REC_W-1:0] rec;
      wire [        3:0] removed;
      reg  [  REC_W-1:0] rec_q;
      reg                removed_q;

      for (slice = 0; slice < SMP_NUM_SLICES; slice = slice + 1) begin : g_slice
        localparam integer LINK = (pos < BARREL_KEYS) ? slice_link(
            0, NUM_BARREL, slice * SMP_NB_SLICE + pos / SMP_CAND_BARREL
        ) : slice_link(
            NUM_BARREL, NUM_ENDCAP, slice * SMP_NE_SLICE + (pos - BARREL_KEYS) / SMP_CAND_ENDCAP
        );
        localparam integer SLOT = (pos < BARREL_KEYS) ? pos % SMP_CAND_BARREL :
            (pos - BARREL_KEYS) % SMP_CAND_ENDCAP;
        localparam integer INDEX = (pos < BARREL_KEYS) ? SMP_CAND_BARREL * LINK + SLOT :
            SMP_CAND_BARREL * NUM_BARREL + SMP_CAND_ENDCAP * (LINK - NUM_BARREL) + SLOT;
        localparam integer EDGE = edge_cand(LINK, SLOT);

        wire [15:0] word = dec_cand[16*INDEX+:16];
        wire [SMP_PT_W-1:0] pt = word[SMP_PT_LSB+:SMP_PT_W];
        wire veto;
        wire not_iso;

        if (EDGE >= 0) begin : g_edge
          assign veto = ovl_veto[INDEX] | xch_veto[EDGE];
          assign not_iso = ovl_not_iso[INDEX] | xch_not_iso[EDGE];
        end else begin : g_inner
          assign veto = ovl_veto[INDEX];
          assign not_iso = ovl_not_iso[INDEX];
        end

        wire present = (|pt) & dec_link_used[LINK];
        wire valid = present & ~veto;

        assign removed[slice] = present & veto;

        assign rec[REC_W*slice+:REC_W] = valid ? {
          pt,
          ~INDEX[SMP_IDX_W-1:0],
          not_iso,
          word[SMP_CFLAGS_LSB+:SMP_CFLAGS_W],
          word[SMP_ROI_LSB+:SMP_ROI_W]
        } : {REC_W{1'b0}};
      end

      always @(posedge clk_sys) begin
        rec_q <= rec[REC_W*dec_slice_q+:REC_W];
        removed_q <= removed[dec_slice_q];
      end

      assign dec_slice_rec_q[REC_W*pos+:REC_W] = rec_q;
      assign dec_slice_rem_q[pos] = removed_q;
    end
  endgenerate

  // An edge key formed before cycle 4 would miss the cross-chip vetoes.
  generate
    if ((SMP_SLICE_START + (NUM_BARREL - 4) / SMP_NB_SLICE < 4) ||
        (SMP_SLICE_START + (NUM_ENDCAP - 4) / SMP_NE_SLICE < 4)) begin : g_slice_error
      $error("smp_cand_dec: edge keys formed before the cross-chip vetoes are known");
    end
  endgenerate

endmodule
