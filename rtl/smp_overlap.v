// Overlap removal and isolation marks between neighbouring sectors, with the region-pair tables in flops.
module smp_overlap #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72,
    parameter integer OVL_PAIRS  = 2,
    parameter integer ISO_PAIRS  = 2,
    parameter integer ISO_SELF   = 2
) (
    clk_sys,
    rst_sys_n,
    tim_phase,
    tim_run,
    lnk_rd_cand_b,
    lnk_rd_cand_e,
    dec_admit_q,
    lnk_frame_good,
    cfg_iso_pt_min,
    ovl_veto,
    ovl_not_iso,
    apb_paddr,
    rbus_ovl_wr,
    rbus_iso_wr,
    rbus_ovl_addr,
    rbus_ovl_wdata,
    rbus_ovl_wstrb,
    rbus_ovl_rdata,
    rbus_iso_rdata
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"
  `include "smp_ovl_bounds.vh"

  localparam integer ENTRY_W = SMP_OVL_ENTRY_W;
  localparam integer NENTRY = SMP_NBOUND * OVL_PAIRS;
  localparam integer NISO = SMP_NBOUND * ISO_PAIRS;
  localparam integer NSELF = 2 * ISO_SELF;  // barrel entries, then endcap
  localparam integer NTABLE = NENTRY + NISO + NSELF;
  localparam integer ENTRY_BYTES = (ENTRY_W + 7) / 8;
  localparam integer BOUND_W = 2 * SMP_OVL_LINK_W;
  localparam integer HIT_W = 2 * SMP_CAND_ENDCAP;  // hit bits per boundary, link A then link B
  localparam LARGE = (NUM_BARREL == 32) && (NUM_ENDCAP == 72);
  localparam SMALL = (NUM_BARREL == 8) && (NUM_ENDCAP == 16);
  localparam [BOUND_W*SMP_OVL_NBOUND_LARGE-1:0] BOUNDS = LARGE ? SMP_OVL_BOUNDS_LARGE :
      {{(BOUND_W * (SMP_OVL_NBOUND_LARGE - SMP_OVL_NBOUND_SMALL)) {1'b0}}, SMP_OVL_BOUNDS_SMALL};
  // Word address of the same-link table inside the isolation region
  localparam [15:0] SELF_OFFSET = SMP_ISO_SELF_BASE - SMP_ISO_BASE;
  localparam integer SELF_ADDR = {18'd0, SELF_OFFSET[15:2]};
  localparam integer SELF_AW = $clog2(NSELF);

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
  input [SMP_PT_W-1:0] cfg_iso_pt_min;
  output reg [SMP_NCAND-1:0] ovl_veto;
  output reg [SMP_NCAND-1:0] ovl_not_iso;
  input [SMP_RBUS_AW+1:2] apb_paddr;  // word address bits of the APB address
  input rbus_ovl_wr;
  input rbus_iso_wr;
  input [SMP_RBUS_AW-1:0] rbus_ovl_addr;
  input [ENTRY_W-1:0] rbus_ovl_wdata;
  input [ENTRY_BYTES-1:0] rbus_ovl_wstrb;
  output [ENTRY_W-1:0] rbus_ovl_rdata;
  output [ENTRY_W-1:0] rbus_iso_rdata;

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
  wire [ENTRY_W*NTABLE-1:0] ovl_table;
  wire [HIT_W*SMP_NBOUND-1:0] ovl_hit;
  wire [HIT_W*SMP_NBOUND-1:0] iso_hit;
  wire [SMP_NCAND-1:0] iso_self;
  wire ovl_match_en = tim_run && (tim_phase == 4'd0);

  // REGION-PAIR TABLES
  // Overlap entries first, then the isolation entries of the boundaries and
  // the same-link entries, all at the register-bus word address of their
  // region.
  genvar entry;
  genvar lane;
  generate
    if (!LARGE && !SMALL) begin : g_no_table
      // The boundary table is generated for the two shipped builds only.
      smp_overlap_build_without_table u_stop ();
    end

    for (entry = 0; entry < NTABLE; entry = entry + 1) begin : g_entry
      localparam ISO = entry >= NENTRY;
      localparam integer ADDR = (entry < NENTRY) ? entry : (entry < NENTRY + NISO) ?
          entry - NENTRY : SELF_ADDR + entry - NENTRY - NISO;
      wire entry_wr = (ISO ? rbus_iso_wr : rbus_ovl_wr) && (rbus_ovl_addr == ADDR[SMP_RBUS_AW-1:0]);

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
  // address then. The register file selects a table only for addresses
  // inside it.
  reg [SMP_RBUS_AW-1:0] ovl_raddr_q;

  always @(posedge clk_sys) begin
    ovl_raddr_q <= apb_paddr;
  end

  wire [ENTRY_W*NISO-1:0] iso_table = ovl_table[ENTRY_W*NENTRY+:ENTRY_W*NISO];
  wire [ENTRY_W*NSELF-1:0] self_table = ovl_table[ENTRY_W*(NENTRY+NISO)+:ENTRY_W*NSELF];
  wire [SELF_AW-1:0] self_raddr = ovl_raddr_q[SELF_AW-1:0];
  wire self_rsel = (ovl_raddr_q >= SELF_ADDR[SMP_RBUS_AW-1:0]) &&
      (ovl_raddr_q < SELF_ADDR[SMP_RBUS_AW-1:0] + NSELF[SMP_RBUS_AW-1:0]);

  assign rbus_ovl_rdata = (ovl_raddr_q < NENTRY[SMP_RBUS_AW-1:0]) ?
      ovl_table[ENTRY_W*ovl_raddr_q+:ENTRY_W] : {ENTRY_W{1'b0}};
  assign rbus_iso_rdata = self_rsel ? self_table[ENTRY_W*self_raddr+:ENTRY_W] :
      (ovl_raddr_q < NISO[SMP_RBUS_AW-1:0]) ? iso_table[ENTRY_W*ovl_raddr_q+:ENTRY_W] : {ENTRY_W{1'b0}};

  // ISOLATION PARTNERS
  // A candidate can make another one not isolated when its pT is not zero
  // and at least ISO_PT_MIN. Admission and frame_good are applied later.
  reg [SMP_NCAND-1:0] iso_partner;
  integer c;

  always @* begin
    for (c = 0; c < SMP_NCAND; c = c + 1) begin
      iso_partner[c] = (|ovl_cand[16*c+SMP_PT_LSB+:SMP_PT_W]) &&
          (ovl_cand[16*c+SMP_PT_LSB+:SMP_PT_W] >= cfg_iso_pt_min);
    end
  end

  // PAIR MATCHING, CYCLE 0
  // An overlap hit only marks the lower candidate of the pair. The higher one
  // has a pT that is not zero unless both are zero, and a candidate with pT
  // zero is dropped by the decoder anyway, so neither pT is checked for zero
  // here. The veto or mark of a candidate that is not valid has no meaning.
  genvar bound;
  generate
    for (bound = 0; bound < SMP_NBOUND; bound = bound + 1) begin : g_bound
      localparam integer LINK_A = link_a(bound);
      localparam integer LINK_B = link_b(bound);
      localparam integer SLOTS_A = link_slots(LINK_A);
      localparam integer SLOTS_B = link_slots(LINK_B);
      localparam integer BASE_A = link_base(LINK_A);
      localparam integer BASE_B = link_base(LINK_B);
      localparam A_ABOVE = LINK_A > LINK_B;  // link A has the higher indices

      wire [16*SLOTS_A-1:0] cand_a = ovl_cand[16*BASE_A+:16*SLOTS_A];
      wire [16*SLOTS_B-1:0] cand_b = ovl_cand[16*BASE_B+:16*SLOTS_B];
      wire [SLOTS_A-1:0] partner_a = iso_partner[BASE_A+:SLOTS_A];
      wire [SLOTS_B-1:0] partner_b = iso_partner[BASE_B+:SLOTS_B];
      wire [ENTRY_W*OVL_PAIRS-1:0] entries = ovl_table[ENTRY_W*OVL_PAIRS*bound+:ENTRY_W*OVL_PAIRS];
      wire [ENTRY_W*ISO_PAIRS-1:0] iso_entries =
          ovl_table[ENTRY_W*(NENTRY+ISO_PAIRS*bound)+:ENTRY_W*ISO_PAIRS];
      reg [OVL_PAIRS*SLOTS_A-1:0] roi_a_hit;  // entry enabled and region of A matched
      reg [OVL_PAIRS*SLOTS_B-1:0] roi_b_hit;
      reg [ISO_PAIRS*SLOTS_A-1:0] iso_a_hit;
      reg [ISO_PAIRS*SLOTS_B-1:0] iso_b_hit;
      reg [SLOTS_A-1:0] lose_a;
      reg [SLOTS_B-1:0] lose_b;
      reg [SLOTS_A-1:0] mark_a;
      reg [SLOTS_B-1:0] mark_b;
      reg [SLOTS_A-1:0] hit_a_q;
      reg [SLOTS_B-1:0] hit_b_q;
      reg [SLOTS_A-1:0] iso_a_q;
      reg [SLOTS_B-1:0] iso_b_q;
      reg match;
      reg iso_match;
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
        for (pair = 0; pair < ISO_PAIRS; pair = pair + 1) begin
          for (i = 0; i < SLOTS_A; i = i + 1) begin
            iso_a_hit[SLOTS_A*pair+i] = iso_entries[ENTRY_W*pair+SMP_OVL_EN] &&
                (cand_a[16*i+SMP_ROI_LSB+:SMP_ROI_W] ==
                 iso_entries[ENTRY_W*pair+SMP_OVL_ROI_A_LSB+:SMP_ROI_W]);
          end
          for (j = 0; j < SLOTS_B; j = j + 1) begin
            iso_b_hit[SLOTS_B*pair+j] = cand_b[16*j+SMP_ROI_LSB+:SMP_ROI_W] ==
                iso_entries[ENTRY_W*pair+SMP_OVL_ROI_B_LSB+:SMP_ROI_W];
          end
        end
      end

      always @* begin
        lose_a = {SLOTS_A{1'b0}};
        lose_b = {SLOTS_B{1'b0}};
        mark_a = {SLOTS_A{1'b0}};
        mark_b = {SLOTS_B{1'b0}};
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

            iso_match = 1'b0;
            for (pair = 0; pair < ISO_PAIRS; pair = pair + 1) begin
              iso_match = iso_match | (iso_a_hit[SLOTS_A*pair+i] & iso_b_hit[SLOTS_B*pair+j]);
            end
            mark_a[i] = mark_a[i] | (iso_match & partner_b[j]);
            mark_b[j] = mark_b[j] | (iso_match & partner_a[i]);
          end
        end
      end

      always @(posedge clk_sys) begin
        if (ovl_match_en) begin
          hit_a_q <= lose_a;
          hit_b_q <= lose_b;
          iso_a_q <= mark_a;
          iso_b_q <= mark_b;
        end
      end

      if (SLOTS_A == SMP_CAND_ENDCAP) begin : g_hit_a
        assign ovl_hit[HIT_W*bound+:SMP_CAND_ENDCAP] = hit_a_q;
        assign iso_hit[HIT_W*bound+:SMP_CAND_ENDCAP] = iso_a_q;
      end else begin : g_hit_a_pad
        assign ovl_hit[HIT_W*bound+:SMP_CAND_ENDCAP] = {
          {(SMP_CAND_ENDCAP - SLOTS_A) {1'b0}}, hit_a_q
        };
        assign iso_hit[HIT_W*bound+:SMP_CAND_ENDCAP] = {
          {(SMP_CAND_ENDCAP - SLOTS_A) {1'b0}}, iso_a_q
        };
      end

      if (SLOTS_B == SMP_CAND_ENDCAP) begin : g_hit_b
        assign ovl_hit[HIT_W*bound+SMP_CAND_ENDCAP+:SMP_CAND_ENDCAP] = hit_b_q;
        assign iso_hit[HIT_W*bound+SMP_CAND_ENDCAP+:SMP_CAND_ENDCAP] = iso_b_q;
      end else begin : g_hit_b_pad
        assign ovl_hit[HIT_W*bound+SMP_CAND_ENDCAP+:SMP_CAND_ENDCAP] = {
          {(SMP_CAND_ENDCAP - SLOTS_B) {1'b0}}, hit_b_q
        };
        assign iso_hit[HIT_W*bound+SMP_CAND_ENDCAP+:SMP_CAND_ENDCAP] = {
          {(SMP_CAND_ENDCAP - SLOTS_B) {1'b0}}, iso_b_q
        };
      end
    end
  endgenerate

  // SAME-LINK MATCHING, CYCLE 0
  // Both candidates of a same-link pair sit on one link, so the mark needs no
  // qualification by the partner's link later.
  genvar own_link;
  generate
    for (own_link = 0; own_link < SMP_NL; own_link = own_link + 1) begin : g_self
      localparam integer SLOTS = link_slots(own_link);
      localparam integer BASE = link_base(own_link);
      localparam integer TYPE = (own_link < NUM_BARREL) ? SMP_TYPE_BARREL : SMP_TYPE_ENDCAP;

      wire [16*SLOTS-1:0] cand = ovl_cand[16*BASE+:16*SLOTS];
      wire [SLOTS-1:0] partner = iso_partner[BASE+:SLOTS];
      wire [ENTRY_W*ISO_SELF-1:0] self_entries =
          ovl_table[ENTRY_W*(NENTRY+NISO+ISO_SELF*TYPE)+:ENTRY_W*ISO_SELF];
      reg [ISO_SELF*SLOTS-1:0] roi_1_hit;  // entry enabled and ROI_1 matched
      reg [ISO_SELF*SLOTS-1:0] roi_2_hit;  // entry enabled and ROI_2 matched
      reg [SLOTS-1:0] mark;
      reg [SLOTS-1:0] self_q;
      integer i;
      integer j;
      integer pair;

      always @* begin
        for (pair = 0; pair < ISO_SELF; pair = pair + 1) begin
          for (i = 0; i < SLOTS; i = i + 1) begin
            roi_1_hit[SLOTS*pair+i] = self_entries[ENTRY_W*pair+SMP_OVL_EN] &&
                (cand[16*i+SMP_ROI_LSB+:SMP_ROI_W] ==
                 self_entries[ENTRY_W*pair+SMP_OVL_ROI_A_LSB+:SMP_ROI_W]);
            roi_2_hit[SLOTS*pair+i] = self_entries[ENTRY_W*pair+SMP_OVL_EN] &&
                (cand[16*i+SMP_ROI_LSB+:SMP_ROI_W] ==
                 self_entries[ENTRY_W*pair+SMP_OVL_ROI_B_LSB+:SMP_ROI_W]);
          end
        end
      end

      always @* begin
        mark = {SLOTS{1'b0}};
        for (i = 0; i < SLOTS; i = i + 1) begin
          for (j = 0; j < SLOTS; j = j + 1) begin
            if (i != j) begin
              for (pair = 0; pair < ISO_SELF; pair = pair + 1) begin
                mark[i] = mark[i] | (partner[j] & (
                    (roi_1_hit[SLOTS*pair+i] & roi_2_hit[SLOTS*pair+j]) |
                    (roi_2_hit[SLOTS*pair+i] & roi_1_hit[SLOTS*pair+j])));
              end
            end
          end
        end
      end

      always @(posedge clk_sys) begin
        if (ovl_match_en) self_q <= mark;
      end

      assign iso_self[BASE+:SLOTS] = self_q;
    end
  endgenerate

  // VETO AND MARKS, CYCLES 1 TO SLICE_START + 3
  // A boundary hit vetoes or marks only while the other candidate's link is
  // admitted in this crossing and has a good frame.
  wire [SMP_NL-1:0] ovl_used = dec_admit_q & lnk_frame_good;
  integer b;
  integer s;

  always @* begin
    ovl_veto = {SMP_NCAND{1'b0}};
    ovl_not_iso = iso_self;
    for (b = 0; b < SMP_NBOUND; b = b + 1) begin
      for (s = 0; s < SMP_CAND_ENDCAP; s = s + 1) begin
        if (s < link_slots(link_a(b))) begin
          ovl_veto[link_base(link_a(b))+s] = ovl_veto[link_base(link_a(b))+s] |
              (ovl_hit[HIT_W*b+s] & ovl_used[link_b(b)]);
          ovl_not_iso[link_base(link_a(b))+s] = ovl_not_iso[link_base(link_a(b))+s] |
              (iso_hit[HIT_W*b+s] & ovl_used[link_b(b)]);
        end
        if (s < link_slots(link_b(b))) begin
          ovl_veto[link_base(link_b(b))+s] = ovl_veto[link_base(link_b(b))+s] |
              (ovl_hit[HIT_W*b+SMP_CAND_ENDCAP+s] & ovl_used[link_a(b)]);
          ovl_not_iso[link_base(link_b(b))+s] = ovl_not_iso[link_base(link_b(b))+s] |
              (iso_hit[HIT_W*b+SMP_CAND_ENDCAP+s] & ovl_used[link_a(b)]);
        end
      end
    end
  end

endmodule
