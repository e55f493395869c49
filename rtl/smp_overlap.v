// Overlap removal between neighbouring sectors, with the region-pair table in flops.
module smp_overlap #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72,
    parameter integer OVL_PAIRS  = 2
) (
    clk_sys,
    rst_sys_n,
    tim_phase,
    tim_run,
    lnk_rd_cand_b,
    lnk_rd_cand_e,
    dec_admit_q,
    lnk_frame_good,
    ovl_veto,
    apb_paddr,
    rbus_ovl_wr,
    rbus_ovl_addr,
    rbus_ovl_wdata,
    rbus_ovl_wstrb,
    rbus_ovl_rdata
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"
  `include "smp_ovl_bounds.vh"

  localparam integer ENTRY_W = SMP_OVL_ENTRY_W;
  localparam integer NENTRY = SMP_NBOUND * OVL_PAIRS;
  localparam integer ENTRY_BYTES = (ENTRY_W + 7) / 8;
  localparam integer ENTRY_AW = $clog2(NENTRY);
  localparam integer BOUND_W = 2 * SMP_OVL_LINK_W;
  localparam integer HIT_W = 2 * SMP_CAND_ENDCAP;  // hit bits per boundary, link A then link B
  localparam LARGE = (NUM_BARREL == 32) && (NUM_ENDCAP == 72);
  localparam SMALL = (NUM_BARREL == 8) && (NUM_ENDCAP == 16);
  localparam [BOUND_W*SMP_OVL_NBOUND_LARGE-1:0] BOUNDS = LARGE ? SMP_OVL_BOUNDS_LARGE :
      {{(BOUND_W * (SMP_OVL_NBOUND_LARGE - SMP_OVL_NBOUND_SMALL)) {1'b0}}, SMP_OVL_BOUNDS_SMALL};
  localparam integer LAST_ENTRY = NENTRY - 1;

  input clk_sys;
  input rst_sys_n;
  input [3:0] tim_phase;
  input tim_run;
  // Candidate flags are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input [32*NUM_BARREL-1:0] lnk_rd_cand_b;
  input [64*NUM_ENDCAP-1:0] lnk_rd_cand_e;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SMP_NL-1:0] dec_admit_q;  // admission of the crossing, from the decoder
  input [SMP_NL-1:0] lnk_frame_good;
  output reg [SMP_NCAND-1:0] ovl_veto;
  input [ENTRY_AW+1:2] apb_paddr;  // entry bits of the APB address
  input rbus_ovl_wr;
  input [SMP_RBUS_AW-1:0] rbus_ovl_addr;
  input [ENTRY_W-1:0] rbus_ovl_wdata;
  input [ENTRY_BYTES-1:0] rbus_ovl_wstrb;
  output [ENTRY_W-1:0] rbus_ovl_rdata;

  // BOUNDARY LINKS
  function integer link_a;
    input integer boundary;
    begin
      link_a = 0;
      link_a[SMP_OVL_LINK_W-1:0] = BOUNDS[BOUND_W*boundary+:SMP_OVL_LINK_W];
    end
  endfunction

  function integer link_b;
    input integer boundary;
    begin
      link_b = 0;
      link_b[SMP_OVL_LINK_W-1:0] = BOUNDS[BOUND_W*boundary+SMP_OVL_LINK_W+:SMP_OVL_LINK_W];
    end
  endfunction

  function integer link_slots;
    input integer link;
    begin
      link_slots = (link < NUM_BARREL) ? SMP_CAND_BARREL : SMP_CAND_ENDCAP;
    end
  endfunction

  function integer link_base;  // index of the link's slot 0
    input integer link;
    begin
      link_base = (link < NUM_BARREL) ? SMP_CAND_BARREL * link :
          SMP_CAND_BARREL * NUM_BARREL + SMP_CAND_ENDCAP * (link - NUM_BARREL);
    end
  endfunction

  // Barrel words already sit at their candidate index, and endcap words follow.
  wire [16*SMP_NCAND-1:0] ovl_cand = {lnk_rd_cand_e, lnk_rd_cand_b};
  wire [ENTRY_W*NENTRY-1:0] ovl_table;
  wire [HIT_W*SMP_NBOUND-1:0] ovl_hit;
  wire ovl_match_en = tim_run && (tim_phase == 4'd0);

  // REGION-PAIR TABLE
  genvar entry;
  genvar lane;
  generate
    if (!LARGE && !SMALL) begin : g_no_table
      // The boundary table is generated for the two shipped builds only.
      smp_overlap_build_without_table u_stop ();
    end

    for (entry = 0; entry < NENTRY; entry = entry + 1) begin : g_entry
      localparam integer ADDR = entry;
      wire entry_wr = rbus_ovl_wr && (rbus_ovl_addr == ADDR[SMP_RBUS_AW-1:0]);

      // One enable per byte lane, as the APB strobes give them
      for (lane = 0; lane < ENTRY_BYTES; lane = lane + 1) begin : g_lane
        localparam integer LSB = 8 * lane;
        localparam integer WIDTH = (ENTRY_W - LSB < 8) ? ENTRY_W - LSB : 8;
        reg [WIDTH-1:0] lane_q;

        always @(posedge clk_sys or negedge rst_sys_n) begin
          if (!rst_sys_n) begin
            lane_q <= {WIDTH{1'b0}};
          end else if (entry_wr && rbus_ovl_wstrb[lane]) begin
            lane_q <= rbus_ovl_wdata[LSB+:WIDTH];
          end
        end

        assign ovl_table[ENTRY_W*entry+LSB+:WIDTH] = lane_q;
      end
    end
  endgenerate

  // TABLE READ-BACK
  // The entry is selected by a copy of the word address, taken from PADDR at
  // every edge, so the multiplexer starts at a register of this unit and not
  // at the far end of the register bus. A transfer acts in the cycle after
  // the register file has taken its address, so the copy holds the same
  // address then. Only the entry bits are kept, because the register file
  // selects the table only for addresses inside it.
  reg [ENTRY_AW-1:0] ovl_raddr_q;

  always @(posedge clk_sys) begin
    ovl_raddr_q <= apb_paddr;
  end

  assign rbus_ovl_rdata = (ovl_raddr_q <= LAST_ENTRY[ENTRY_AW-1:0]) ?
      ovl_table[ENTRY_W*ovl_raddr_q+:ENTRY_W] : {ENTRY_W{1'b0}};

  // PAIR MATCHING, CYCLE 0
  // A hit only marks the lower candidate of the pair. The higher one has a
  // pT that is not zero unless both are zero, and a candidate with pT zero is
  // dropped by the decoder anyway, so neither pT is checked for zero here.
  // The veto of a candidate that is not valid has no meaning.
  genvar bound;
  generate
    for (bound = 0; bound < SMP_NBOUND; bound = bound + 1) begin : g_bound
      localparam integer LINK_A = link_a(bound);
      localparam integer LINK_B = link_b(bound);
      localparam integer SLOTS_A = link_slots(LINK_A);
      localparam integer SLOTS_B = link_slots(LINK_B);
      localparam A_ABOVE = LINK_A > LINK_B;  // link A has the higher indices

      wire [16*SLOTS_A-1:0] cand_a = ovl_cand[16*link_base(LINK_A)+:16*SLOTS_A];
      wire [16*SLOTS_B-1:0] cand_b = ovl_cand[16*link_base(LINK_B)+:16*SLOTS_B];
      wire [ENTRY_W*OVL_PAIRS-1:0] entries = ovl_table[ENTRY_W*OVL_PAIRS*bound+:ENTRY_W*OVL_PAIRS];
      reg [OVL_PAIRS*SLOTS_A-1:0] roi_a_hit;  // entry enabled and region of A matched
      reg [OVL_PAIRS*SLOTS_B-1:0] roi_b_hit;
      reg [SLOTS_A-1:0] lose_a;
      reg [SLOTS_B-1:0] lose_b;
      reg [SLOTS_A-1:0] hit_a_q;
      reg [SLOTS_B-1:0] hit_b_q;
      reg match;
      reg a_loses;
      reg [SMP_PT_W-1:0] pt_a;
      reg [SMP_PT_W-1:0] pt_b;
      integer i;
      integer j;
      integer pair;

      always @* begin
        for (pair = 0; pair < OVL_PAIRS; pair = pair + 1) begin
          for (i = 0; i < SLOTS_A; i = i + 1) begin
            roi_a_hit[SLOTS_A*pair+i] = entries[ENTRY_W*pair+SMP_OVL_EN] &&
                (cand_a[16*i+SMP_ROI_LSB+:SMP_ROI_W] ==
                 entries[ENTRY_W*pair+SMP_OVL_ROI_A_LSB+:SMP_ROI_W]);
          end
          for (j = 0; j < SLOTS_B; j = j + 1) begin
            roi_b_hit[SLOTS_B*pair+j] = cand_b[16*j+SMP_ROI_LSB+:SMP_ROI_W] ==
                entries[ENTRY_W*pair+SMP_OVL_ROI_B_LSB+:SMP_ROI_W];
          end
        end
      end

      always @* begin
        lose_a = {SLOTS_A{1'b0}};
        lose_b = {SLOTS_B{1'b0}};
        for (i = 0; i < SLOTS_A; i = i + 1) begin
          for (j = 0; j < SLOTS_B; j = j + 1) begin
            match = 1'b0;
            for (pair = 0; pair < OVL_PAIRS; pair = pair + 1) begin
              match = match | (roi_a_hit[SLOTS_A*pair+i] & roi_b_hit[SLOTS_B*pair+j]);
            end
            pt_a = cand_a[16*i+SMP_PT_LSB+:SMP_PT_W];
            pt_b = cand_b[16*j+SMP_PT_LSB+:SMP_PT_W];
            a_loses = (pt_a < pt_b) || ((pt_a == pt_b) && A_ABOVE);
            lose_a[i] = lose_a[i] | (match & a_loses);
            lose_b[j] = lose_b[j] | (match & ~a_loses);
          end
        end
      end

      always @(posedge clk_sys) begin
        if (ovl_match_en) begin
          hit_a_q <= lose_a;
          hit_b_q <= lose_b;
        end
      end

      if (SLOTS_A == SMP_CAND_ENDCAP) begin : g_hit_a
        assign ovl_hit[HIT_W*bound+:SMP_CAND_ENDCAP] = hit_a_q;
      end else begin : g_hit_a_pad
        assign ovl_hit[HIT_W*bound+:SMP_CAND_ENDCAP] = {
          {(SMP_CAND_ENDCAP - SLOTS_A) {1'b0}}, hit_a_q
        };
      end

      if (SLOTS_B == SMP_CAND_ENDCAP) begin : g_hit_b
        assign ovl_hit[HIT_W*bound+SMP_CAND_ENDCAP+:SMP_CAND_ENDCAP] = hit_b_q;
      end else begin : g_hit_b_pad
        assign ovl_hit[HIT_W*bound+SMP_CAND_ENDCAP+:SMP_CAND_ENDCAP] = {
          {(SMP_CAND_ENDCAP - SLOTS_B) {1'b0}}, hit_b_q
        };
      end
    end
  endgenerate

  // VETO, CYCLES 1 TO 4
  // A hit vetoes only while the other candidate's link is admitted in this
  // crossing and has a good frame.
  wire [SMP_NL-1:0] ovl_used = dec_admit_q & lnk_frame_good;
  integer b;
  integer s;

  always @* begin
    ovl_veto = {SMP_NCAND{1'b0}};
    for (b = 0; b < SMP_NBOUND; b = b + 1) begin
      for (s = 0; s < SMP_CAND_ENDCAP; s = s + 1) begin
        if (s < link_slots(link_a(b))) begin
          ovl_veto[link_base(link_a(b))+s] = ovl_veto[link_base(link_a(b))+s] |
              (ovl_hit[HIT_W*b+s] & ovl_used[link_b(b)]);
        end
        if (s < link_slots(link_b(b))) begin
          ovl_veto[link_base(link_b(b))+s] = ovl_veto[link_base(link_b(b))+s] |
              (ovl_hit[HIT_W*b+SMP_CAND_ENDCAP+s] & ovl_used[link_a(b)]);
        end
      end
    end
  end

endmodule
