// Candidate exchange with the neighbouring chips at the lower and the upper end of the sector rings.
module smp_xchg #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    clk_sys,
    rst_sys_n,
    tim_run,
    tim_phase,
    tim_bc,
    cfg_trig_age,
    cfg_orbit_len,
    lnk_rd_cand_b,
    lnk_rd_cand_e,
    dec_admit_q,
    lnk_frame_pass,
    cfg_iso_pt_min,
    cfg_xch_en,
    spy_play_edge,
    apb_paddr,
    rbus_xch_wr,
    rbus_ovl_addr,
    rbus_ovl_wdata,
    rbus_ovl_wstrb,
    rbus_xch_rdata,
    xl_tx_data,
    xu_tx_data,
    xl_rx_data,
    xu_rx_data,
    xch_veto,
    xch_not_iso,
    xch_used,
    xch_played,
    xch_bad
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  localparam integer ENDS = SMP_XCH_ENDS;
  localparam integer BOUNDS = SMP_XCH_BOUNDS;
  localparam integer NCAND = SMP_XCH_CAND;  // edge candidates per end
  localparam integer OVL_PAIRS = SMP_OVL_PAIRS;
  localparam integer ISO_PAIRS = SMP_ISO_PAIRS;
  localparam integer NOVL = ENDS * SMP_XCH_OVL_ENTRIES;  // overlap entries of both ends
  localparam integer NISO = ENDS * SMP_XCH_ISO_ENTRIES;
  localparam integer NTABLE = NOVL + NISO;
  localparam integer ENTRY_W = SMP_XCH_ENTRY_W;
  localparam integer A_W = SMP_XCH_A_W;
  localparam integer W = SMP_XCH_W;
  localparam integer CRC_BYTES = SMP_XCH_CRC_BYTES;
  localparam integer PT_W = SMP_PT_W;
  localparam integer ROI_W = SMP_ROI_W;
  localparam integer ROI_LANE = SMP_XCH_ROI_LSB / 8;
  localparam integer EN_LANE = SMP_XCH_EN / 8;
  // Word addresses of the tables in the register-bus region
  localparam integer OVL_ADDR = {22'd0, SMP_XCH_OVL_BASE[SMP_RBUS_AW+1:2]};
  localparam integer ISO_ADDR = {22'd0, SMP_XCH_ISO_BASE[SMP_RBUS_AW+1:2]};

  localparam [3:0] LAUNCH_A_PHASE = 4'd0;  // group A registered at the end of this cycle
  localparam [3:0] LAUNCH_B_PHASE = 4'd1;
  localparam [3:0] TAKE_A_PHASE = 4'd2;  // first capture of group A
  localparam [3:0] CHECK_PHASE = 4'd3;  // second capture, checks and marks

  input clk_sys;
  input rst_sys_n;
  input tim_run;
  input [3:0] tim_phase;
  input [SMP_BCID_W-1:0] tim_bc;
  input [SMP_BCID_W-1:0] cfg_trig_age;
  input [SMP_BCID_W-1:0] cfg_orbit_len;
  // Only the edge links are used here, and not their candidate flags.
  /* verilator lint_off UNUSEDSIGNAL */
  input [32*NUM_BARREL-1:0] lnk_rd_cand_b;
  input [64*NUM_ENDCAP-1:0] lnk_rd_cand_e;
  input [SMP_NL-1:0] dec_admit_q;  // admission of the crossing, from the decoder
  input [SMP_NL-1:0] lnk_frame_pass;  // frame check of cycle 0, not registered
  /* verilator lint_on UNUSEDSIGNAL */
  input [PT_W-1:0] cfg_iso_pt_min;
  input [ENDS-1:0] cfg_xch_en;
  input [ENDS-1:0] spy_play_edge;  // an edge link of the end is played, cycles 0 to 10
  input [SMP_RBUS_AW+1:2] apb_paddr;  // word address bits of the APB address
  input rbus_xch_wr;
  input [SMP_RBUS_AW-1:0] rbus_ovl_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  input [SMP_OVL_ENTRY_W-1:0] rbus_ovl_wdata;
  input [2:0] rbus_ovl_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  output [31:0] rbus_xch_rdata;
  output [W-1:0] xl_tx_data;
  output [W-1:0] xu_tx_data;
  input [W-1:0] xl_rx_data;
  input [W-1:0] xu_rx_data;
  output [SMP_XCH_NCAND-1:0] xch_veto;
  output [SMP_XCH_NCAND-1:0] xch_not_iso;
  output [ENDS-1:0] xch_used;
  output [ENDS-1:0] xch_played;  // the used word was played, cycles 4 to 14
  output [ENDS-1:0] xch_bad;

  // EDGE LINKS
  function integer edge_link;
    input integer end_x;
    input integer bound;
    begin
      case (4 * end_x + bound)
        0: edge_link = SMP_XCH_LINK_L0;
        1: edge_link = SMP_XCH_LINK_L1;
        2: edge_link = SMP_XCH_LINK_L2;
        3: edge_link = SMP_XCH_LINK_L3;
        4: edge_link = SMP_XCH_LINK_U0;
        5: edge_link = SMP_XCH_LINK_U1;
        6: edge_link = SMP_XCH_LINK_U2;
        default: edge_link = SMP_XCH_LINK_U3;
      endcase
    end
  endfunction

  function integer bound_slots;
    input integer bound;
    begin
      bound_slots = (bound < 2) ? SMP_CAND_BARREL : SMP_CAND_ENDCAP;
    end
  endfunction

  function integer bound_first;  // first edge candidate of the boundary within its end
    input integer bound;
    begin
      bound_first = (bound < 2) ? SMP_CAND_BARREL * bound : 4 + SMP_CAND_ENDCAP * (bound - 2);
    end
  endfunction

  function integer link_base;  // candidate index of the link's slot 0
    input integer link;
    begin
      link_base = (link < NUM_BARREL) ? SMP_CAND_BARREL * link :
          SMP_CAND_BARREL * NUM_BARREL + SMP_CAND_ENDCAP * (link - NUM_BARREL);
    end
  endfunction

  function automatic [PT_W-1:0] pt_max;
    input [PT_W-1:0] a;
    input [PT_W-1:0] b;
    begin
      pt_max = (a > b) ? a : b;
    end
  endfunction

  // Barrel words already sit at their candidate index, and endcap words follow.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16*SMP_NCAND-1:0] xch_cand = {lnk_rd_cand_e, lnk_rd_cand_b};
  /* verilator lint_on UNUSEDSIGNAL */
  wire xch_launch_a = tim_run && (tim_phase == LAUNCH_A_PHASE);
  wire xch_launch_b = tim_run && (tim_phase == LAUNCH_B_PHASE);
  wire xch_take_a = tim_run && (tim_phase == TAKE_A_PHASE);
  wire xch_check = tim_run && (tim_phase == CHECK_PHASE);

  // CROSS-CHIP TABLES
  // Overlap entries of both ends, then the isolation entries, each stored
  // as {EN, ROI_LOCAL} and written through the byte lanes of its two fields.
  wire [ENTRY_W*NTABLE-1:0] xch_table;
  wire [NTABLE-1:0] xch_rsel;  // entry addressed by the read-back
  reg [SMP_RBUS_AW-1:0] xch_raddr_q;

  genvar entry;
  generate
    for (entry = 0; entry < NTABLE; entry = entry + 1) begin : g_entry
      localparam integer ADDR = (entry < NOVL) ? OVL_ADDR + entry : ISO_ADDR + entry - NOVL;
      wire entry_wr = rbus_xch_wr && (rbus_ovl_addr == ADDR[SMP_RBUS_AW-1:0]);
      reg [ROI_W-1:0] roi_q;
      reg en_q;

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          roi_q <= {ROI_W{1'b0}};
          en_q  <= 1'b0;
        end else if (entry_wr) begin
          if (rbus_ovl_wstrb[ROI_LANE]) roi_q <= rbus_ovl_wdata[SMP_XCH_ROI_LSB+:ROI_W];
          if (rbus_ovl_wstrb[EN_LANE]) en_q <= rbus_ovl_wdata[SMP_XCH_EN];
        end
      end

      assign xch_table[ENTRY_W*entry+:ENTRY_W] = {en_q, roi_q};
      assign xch_rsel[entry] = xch_raddr_q == ADDR[SMP_RBUS_AW-1:0];
    end
  endgenerate

  // TABLE READ-BACK
  // As for the other region-pair tables, the entry is selected by a copy of
  // the word address taken from PADDR at every edge, which holds the address
  // of a transfer in the cycle in which the register file samples the data.
  reg [ENTRY_W-1:0] xch_rentry;
  integer r;

  always @(posedge clk_sys) begin
    xch_raddr_q <= apb_paddr;
  end

  always @* begin
    xch_rentry = {ENTRY_W{1'b0}};
    for (r = 0; r < NTABLE; r = r + 1) begin
      xch_rentry = xch_rentry | ({ENTRY_W{xch_rsel[r]}} & xch_table[ENTRY_W*r+:ENTRY_W]);
    end
  end

  assign rbus_xch_rdata = {
    {(31 - SMP_XCH_EN) {1'b0}},
    xch_rentry[ROI_W],
    {(SMP_XCH_EN - ROI_W) {1'b0}},
    xch_rentry[ROI_W-1:0]
  };

  // CROSSING STATE
  // The first crossing after reset sends its words but ignores the words
  // received, since the neighbour may have sent nothing valid before it.
  reg [ENDS-1:0] xch_en_q;  // XCH_EN held in cycle 0
  reg xch_seen_q;  // a crossing has started since reset
  reg xch_first_q;  // this crossing is the first one

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      xch_en_q <= {ENDS{1'b0}};
      xch_seen_q <= 1'b0;
      xch_first_q <= 1'b0;
    end else if (xch_launch_a) begin
      xch_en_q <= cfg_xch_en;
      xch_seen_q <= 1'b1;
      xch_first_q <= ~xch_seen_q;
    end
  end

  // FRAME BCID, CYCLE 0
  wire [SMP_BCID_W:0] xch_age_diff = {1'b0, tim_bc} - {1'b0, cfg_trig_age};
  wire [SMP_BCID_W-1:0] xch_bcid = xch_age_diff[SMP_BCID_W] ?
      xch_age_diff[SMP_BCID_W-1:0] + cfg_orbit_len : xch_age_diff[SMP_BCID_W-1:0];

  // ENDS
  wire [W*ENDS-1:0] xch_tx;
  wire [W*ENDS-1:0] xch_rx = {xu_rx_data, xl_rx_data};

  genvar x;
  genvar k;
  genvar slot;
  generate
    for (x = 0; x < ENDS; x = x + 1) begin : g_end
      localparam [0:0] UPPER = x;

      wire [PT_W*SMP_XCH_OVL_ENTRIES-1:0] send_pt;  // PT field of every overlap entry
      wire [SMP_XCH_ISO_ENTRIES-1:0] send_iso;
      wire [A_W-1:0] send_a;
      reg [A_W-1:0] tx_a_q;
      reg [7:0] tx_b_q;
      reg [A_W-1:0] cap_a_q;  // group A taken at edge 3
      wire [7:0] crc;  // of the word sent in cycle 1, of the capture in cycle 3
      wire [A_W-1:0] rx_a = xch_rx[W*x+:A_W];
      wire [7:0] rx_b = xch_rx[W*x+SMP_XCH_CRC_LSB+:8];
      wire [NCAND-1:0] lose;
      wire [NCAND-1:0] mark;

      // SEND, CYCLE 0
      assign send_a[SMP_XCH_PT_LSB+:PT_W*SMP_XCH_OVL_ENTRIES] = send_pt;
      assign send_a[SMP_XCH_ISO_LSB+:SMP_XCH_ISO_ENTRIES] = send_iso;
      assign send_a[SMP_XCH_BCID_LSB+:SMP_BCID_W] = xch_bcid;
      assign send_a[SMP_XCH_MARK] = 1'b1;
      assign send_a[SMP_XCH_END] = UPPER;
      assign send_a[SMP_XCH_PLAYED] = spy_play_edge[x];

      // Group A leaves at edge 1 and group B, its CRC, at edge 2. Both are
      // held for the whole crossing, so the neighbour can take them two
      // edges after their launch.
      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          tx_a_q <= {A_W{1'b0}};
          tx_b_q <= 8'd0;
        end else begin
          if (xch_launch_a) tx_a_q <= cfg_xch_en[x] ? send_a : {A_W{1'b0}};
          if (xch_launch_b) tx_b_q <= crc;
        end
      end

      assign xch_tx[W*x+:W] = {tx_b_q, tx_a_q};

      // RECEIVE
      // The CRC and the header are checked on the capture of edge 3 in cycle
      // 3. The word at the port at edge 4 is only compared with that
      // capture, so the checks hold for the capture of edge 4 as well, and
      // the vetoes leave this unit already qualified.
      always @(posedge clk_sys) begin
        if (xch_take_a) cap_a_q <= rx_a;
      end

      // One CRC serves the word sent in cycle 1 and the capture in cycle 3.
      wire [A_W-1:0] crc_in = xch_launch_b ? tx_a_q : cap_a_q;

      smp_crc8 #(
          .NUM_BYTES(CRC_BYTES),
          .POLY     (SMP_CRC_POLY),
          .INIT     (SMP_CRC_INIT)
      ) u_crc (
          .crc_data({{(8 * CRC_BYTES - A_W) {1'b0}}, crc_in}),
          .crc_out (crc)
      );

      wire head_ok = cap_a_q[SMP_XCH_MARK] && (cap_a_q[SMP_XCH_END] == ~UPPER) &&
          (cap_a_q[SMP_XCH_BCID_LSB+:SMP_BCID_W] == tx_a_q[SMP_XCH_BCID_LSB+:SMP_BCID_W]);
      wire good = xch_en_q[x] && !xch_first_q && head_ok && (rx_a == cap_a_q) && (rx_b == crc);

      reg [NCAND-1:0] veto_q;
      reg [NCAND-1:0] not_iso_q;
      reg used_q;
      reg played_q;
      reg bad_q;

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          veto_q <= {NCAND{1'b0}};
          not_iso_q <= {NCAND{1'b0}};
          used_q <= 1'b0;
          played_q <= 1'b0;
          bad_q <= 1'b0;
        end else begin
          if (xch_check) begin
            veto_q <= good ? lose : {NCAND{1'b0}};
            not_iso_q <= good ? mark : {NCAND{1'b0}};
            used_q <= good;
            played_q <= good && cap_a_q[SMP_XCH_PLAYED];
          end
          bad_q <= xch_check && xch_en_q[x] && !xch_first_q && !good;
        end
      end

      assign xch_veto[NCAND*x+:NCAND] = veto_q;
      assign xch_not_iso[NCAND*x+:NCAND] = not_iso_q;
      assign xch_used[x] = used_q;
      assign xch_played[x] = played_q;
      assign xch_bad[x] = bad_q;

      // EDGE BOUNDARIES
      for (k = 0; k < BOUNDS; k = k + 1) begin : g_bound
        localparam integer LINK = edge_link(x, k);
        localparam integer SLOTS = bound_slots(k);
        localparam integer FIRST = bound_first(k);
        localparam integer BASE = link_base(LINK);

        wire [16*SLOTS-1:0] cand = xch_cand[16*BASE+:16*SLOTS];
        wire [ENTRY_W*OVL_PAIRS-1:0] ovl_entries =
            xch_table[ENTRY_W*(SMP_XCH_OVL_ENTRIES*x+OVL_PAIRS*k)+:ENTRY_W*OVL_PAIRS];
        wire [ENTRY_W*ISO_PAIRS-1:0] iso_entries =
            xch_table[ENTRY_W*(NOVL+SMP_XCH_ISO_ENTRIES*x+ISO_PAIRS*k)+:ENTRY_W*ISO_PAIRS];
        wire link_ok = dec_admit_q[LINK] && lnk_frame_pass[LINK];
        reg [OVL_PAIRS*SLOTS-1:0] ovl_match;  // slot s of entry e at e * SLOTS + s
        reg [ISO_PAIRS*SLOTS-1:0] iso_match;
        reg [PT_W*4-1:0] pt_hit;  // pT of each matching slot, zero otherwise
        reg [PT_W-1:0] pt_low;  // maximum of slots 0 and 1
        reg [PT_W-1:0] pt_high;
        reg [PT_W*OVL_PAIRS-1:0] pt_field;
        reg [ISO_PAIRS-1:0] iso_field;
        reg [OVL_PAIRS*SLOTS-1:0] ovl_match_q;
        reg [ISO_PAIRS*SLOTS-1:0] iso_match_q;
        reg [SLOTS-1:0] lose_slot;
        reg [SLOTS-1:0] mark_slot;
        wire [PT_W*SLOTS-1:0] cand_pt;
        reg [PT_W-1:0] pt_own;
        reg [PT_W-1:0] pt_rx;
        integer e;
        integer s;
        integer i;
        integer j;

        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_pt
          assign cand_pt[PT_W*slot+:PT_W] = cand[16*slot+SMP_PT_LSB+:PT_W];
        end

        // MATCHING, CYCLE 0
        // Every slot of the edge link shares the link's admission and frame
        // check, so the fields are qualified by them last, after the pT
        // maximum.
        always @* begin
          for (e = 0; e < OVL_PAIRS; e = e + 1) begin
            pt_hit = {4 * PT_W{1'b0}};
            for (s = 0; s < SLOTS; s = s + 1) begin
              ovl_match[SLOTS*e+s] = ovl_entries[ENTRY_W*e+ROI_W] &&
                  (cand[16*s+SMP_ROI_LSB+:ROI_W] == ovl_entries[ENTRY_W*e+:ROI_W]);
              pt_hit[PT_W*s+:PT_W] = ovl_match[SLOTS*e+s] ? cand[16*s+SMP_PT_LSB+:PT_W] : {PT_W{1'b0}};
            end
            pt_low = pt_max(pt_hit[0+:PT_W], pt_hit[PT_W+:PT_W]);
            pt_high = pt_max(pt_hit[2*PT_W+:PT_W], pt_hit[3*PT_W+:PT_W]);
            pt_field[PT_W*e+:PT_W] = {PT_W{link_ok}} & pt_max(pt_low, pt_high);
          end

          for (e = 0; e < ISO_PAIRS; e = e + 1) begin
            iso_field[e] = 1'b0;
            for (s = 0; s < SLOTS; s = s + 1) begin
              iso_match[SLOTS*e+s] = iso_entries[ENTRY_W*e+ROI_W] &&
                  (cand[16*s+SMP_ROI_LSB+:ROI_W] == iso_entries[ENTRY_W*e+:ROI_W]);
              iso_field[e] = iso_field[e] | (iso_match[SLOTS*e+s] &&
                  (cand_pt[PT_W*s+:PT_W] != {PT_W{1'b0}}) && (cand_pt[PT_W*s+:PT_W] >= cfg_iso_pt_min));
            end
            iso_field[e] = iso_field[e] & link_ok;
          end
        end

        assign send_pt[PT_W*OVL_PAIRS*k+:PT_W*OVL_PAIRS] = pt_field;
        assign send_iso[ISO_PAIRS*k+:ISO_PAIRS] = iso_field;

        // The receive side compares our own candidates with the word of the
        // neighbour in cycle 3 with the tables of cycle 0. Their pT is read
        // from the slot again, which holds the frame until the last slice of
        // the sorter has taken it.
        always @(posedge clk_sys) begin
          if (xch_launch_a) begin
            ovl_match_q <= ovl_match;
            iso_match_q <= iso_match;
          end
        end

        // CROSS-CHIP VETO AND MARK, CYCLE 3
        // A tie across an end is lost by the candidate at the upper end.
        always @* begin
          for (i = 0; i < SLOTS; i = i + 1) begin
            lose_slot[i] = 1'b0;
            mark_slot[i] = 1'b0;
            pt_own = cand_pt[PT_W*i+:PT_W];
            for (j = 0; j < OVL_PAIRS; j = j + 1) begin
              pt_rx = cap_a_q[SMP_XCH_PT_LSB+PT_W*(OVL_PAIRS*k+j)+:PT_W];
              lose_slot[i] = lose_slot[i] | (ovl_match_q[SLOTS*j+i] &&
                  (pt_rx != {PT_W{1'b0}}) && ((pt_rx > pt_own) || ((pt_rx == pt_own) && UPPER)));
            end
            for (j = 0; j < ISO_PAIRS; j = j + 1) begin
              mark_slot[i] = mark_slot[i] |
                  (iso_match_q[SLOTS*j+i] && cap_a_q[SMP_XCH_ISO_LSB+ISO_PAIRS*k+j]);
            end
          end
        end

        assign lose[FIRST+:SLOTS] = lose_slot;
        assign mark[FIRST+:SLOTS] = mark_slot;
      end
    end
  endgenerate

  // OUTPUTS
  assign xl_tx_data = xch_tx[0+:W];
  assign xu_tx_data = xch_tx[W+:W];

endmodule
