// Two exchange units of the small build connected as a ring of two chips, with the pairwise rules across both ends.
module smp_xchg_fv (
    input logic clk_sys,
    input logic [1:0] rst_sys_n,  // chip c at bit c
    input logic fv_start,  // first BCR
    input logic [3:0] fv_start_phase,  // first phase after it, as PHASE_ADJ gives it
    input logic [2*12-1:0] tim_bc,
    input logic [2*12-1:0] cfg_trig_age,
    input logic [2*12-1:0] cfg_orbit_len,
    input logic [2*32*8-1:0] lnk_rd_cand_b,
    input logic [2*64*16-1:0] lnk_rd_cand_e,
    input logic [2*24-1:0] dec_admit_q,
    input logic [2*24-1:0] lnk_frame_pass,
    input logic [2*4-1:0] cfg_iso_pt_min,
    input logic [2*2-1:0] cfg_xch_en,
    input logic [2*2-1:0] spy_play_edge,
    input logic [2*10-1:0] apb_paddr,
    input logic [1:0] rbus_xch_wr,
    input logic [2*10-1:0] rbus_ovl_addr,
    input logic [2*17-1:0] rbus_ovl_wdata,
    input logic [2*3-1:0] rbus_ovl_wstrb
);

  localparam int NB = 8;
  localparam int NE = 16;
  localparam int HB = NB / 2;
  localparam int HE = NE / 2;
  localparam int W = 63;
  localparam int PAIRS = 2;  // overlap and isolation entries per edge boundary
  localparam int NENTRY = 2 * 4 * PAIRS;  // entries of one table, both ends
  localparam int OVL_WORD = 10'h300;  // 0x5C00 in the region
  localparam int ISO_WORD = 10'h320;  // 0x5C80

  // SHARED TIMING
  // Both chips see the same BCR and PHASE_ADJ, so one timing unit drives
  // both: stopped until the first BCR, then phases 0 to 10 for ever from
  // any first phase. A chip in reset is modelled by its own reset alone,
  // which clears its whole exchange state.
  logic fv_run_q = 1'b0;
  logic [3:0] fv_phase_q = 4'd0;

  always_ff @(posedge clk_sys) begin
    if (!fv_run_q) begin
      fv_run_q   <= fv_start;
      fv_phase_q <= fv_start ? fv_start_phase : 4'd0;
    end else begin
      fv_phase_q <= (fv_phase_q == 4'd10) ? 4'd0 : fv_phase_q + 4'd1;
    end
  end

  always_comb assume (fv_start_phase <= 4'd10);

  // Both chips start in reset. Either can be reset again at any time.
  logic fv_init_q = 1'b1;

  always_ff @(posedge clk_sys) fv_init_q <= 1'b0;

  always_comb if (fv_init_q) assume (rst_sys_n == 2'b00);

  // CHIPS
  logic [ 2*W-1:0] xl_tx_data;
  logic [ 2*W-1:0] xu_tx_data;
  logic [ 2*W-1:0] xl_rx_data;
  logic [ 2*W-1:0] xu_rx_data;
  logic [2*24-1:0] xch_veto;
  logic [2*24-1:0] xch_not_iso;
  logic [ 2*2-1:0] xch_used;
  logic [ 2*2-1:0] xch_played;
  logic [ 2*2-1:0] xch_bad;
  logic [2*32-1:0] rbus_xch_rdata;

  `define SMP_XCHG_FV_CHIP(c) \
  smp_xchg #( \
      .NUM_BARREL(NB), \
      .NUM_ENDCAP(NE) \
  ) u_chip``c ( \
      .clk_sys       (clk_sys), \
      .rst_sys_n     (rst_sys_n[c]), \
      .tim_run       (fv_run_q), \
      .tim_phase     (fv_phase_q), \
      .tim_bc        (tim_bc[12*c+:12]), \
      .cfg_trig_age  (cfg_trig_age[12*c+:12]), \
      .cfg_orbit_len (cfg_orbit_len[12*c+:12]), \
      .lnk_rd_cand_b (lnk_rd_cand_b[32*NB*c+:32*NB]), \
      .lnk_rd_cand_e (lnk_rd_cand_e[64*NE*c+:64*NE]), \
      .dec_admit_q   (dec_admit_q[24*c+:24]), \
      .lnk_frame_pass(lnk_frame_pass[24*c+:24]), \
      .cfg_iso_pt_min(cfg_iso_pt_min[4*c+:4]), \
      .cfg_xch_en    (cfg_xch_en[2*c+:2]), \
      .spy_play_edge (spy_play_edge[2*c+:2]), \
      .apb_paddr     (apb_paddr[10*c+:10]), \
      .rbus_xch_wr   (rbus_xch_wr[c]), \
      .rbus_ovl_addr (rbus_ovl_addr[10*c+:10]), \
      .rbus_ovl_wdata(rbus_ovl_wdata[17*c+:17]), \
      .rbus_ovl_wstrb(rbus_ovl_wstrb[3*c+:3]), \
      .rbus_xch_rdata(rbus_xch_rdata[32*c+:32]), \
      .xl_tx_data    (xl_tx_data[W*c+:W]), \
      .xu_tx_data    (xu_tx_data[W*c+:W]), \
      .xl_rx_data    (xl_rx_data[W*c+:W]), \
      .xu_rx_data    (xu_rx_data[W*c+:W]), \
      .xch_veto      (xch_veto[24*c+:24]), \
      .xch_not_iso   (xch_not_iso[24*c+:24]), \
      .xch_used      (xch_used[2*c+:2]), \
      .xch_played    (xch_played[2*c+:2]), \
      .xch_bad       (xch_bad[2*c+:2]) \
  ); \
  smp_xchg_chk u_chk``c ( \
      .clk_sys      (clk_sys), \
      .rst_sys_n    (rst_sys_n[c]), \
      .tim_run      (fv_run_q), \
      .tim_phase    (fv_phase_q), \
      .tim_bc       (tim_bc[12*c+:12]), \
      .cfg_trig_age (cfg_trig_age[12*c+:12]), \
      .cfg_orbit_len(cfg_orbit_len[12*c+:12]), \
      .cfg_xch_en   (cfg_xch_en[2*c+:2]), \
      .spy_play_edge(spy_play_edge[2*c+:2]), \
      .xl_tx_data   (xl_tx_data[W*c+:W]), \
      .xu_tx_data   (xu_tx_data[W*c+:W]), \
      .xl_rx_data   (xl_rx_data[W*c+:W]), \
      .xu_rx_data   (xu_rx_data[W*c+:W]), \
      .xch_veto     (xch_veto[24*c+:24]), \
      .xch_not_iso  (xch_not_iso[24*c+:24]), \
      .xch_used     (xch_used[2*c+:2]), \
      .xch_played   (xch_played[2*c+:2]), \
      .xch_bad      (xch_bad[2*c+:2]) \
  );

  `SMP_XCHG_FV_CHIP(0)
  `SMP_XCHG_FV_CHIP(1)

  // BOARD
  // The upper port of each chip drives the lower port of the other. One
  // register per direction stands for the two periods of the board: a word
  // launched at edge n is at the far port from cycle n + 1 on and is taken
  // there at edge n + 2, so group A of edge 1 is seen at edges 3 and 4 and
  // group B of edge 2 at edge 4.
  logic [W-1:0] fv_board_0u_q;  // chip 0 upper end to chip 1 lower end
  logic [W-1:0] fv_board_1l_q;
  logic [W-1:0] fv_board_1u_q;
  logic [W-1:0] fv_board_0l_q;

  always_ff @(posedge clk_sys) begin
    fv_board_0u_q <= xu_tx_data[0+:W];
    fv_board_1l_q <= xl_tx_data[W+:W];
    fv_board_1u_q <= xu_tx_data[W+:W];
    fv_board_0l_q <= xl_tx_data[0+:W];
  end

  assign xl_rx_data = {fv_board_0u_q, fv_board_1u_q};
  assign xu_rx_data = {fv_board_0l_q, fv_board_1l_q};

  // CROSS-CHIP TABLES
  // Written from the table bus as the register map gives them, entry e of
  // edge boundary k of end x at word (4x + k) * 2 + e of each table, as
  // {EN, ROI_LOCAL}. Overlap entries of chip c come first.
  wire [2*2*NENTRY*9-1:0] fv_table;
  logic [2*10-1:0] fv_raddr_q;

  for (genvar c = 0; c < 2; c++) begin : g_table
    for (genvar i = 0; i < 2 * NENTRY; i++) begin : g_entry
      localparam int WORD = (i < NENTRY) ? OVL_WORD + i : ISO_WORD + i - NENTRY;
      wire wr = rbus_xch_wr[c] && rbus_ovl_addr[10*c+:10] == 10'(WORD);
      logic [7:0] roi_q;
      logic en_q;

      always_ff @(posedge clk_sys or negedge rst_sys_n[c]) begin
        if (!rst_sys_n[c]) begin
          roi_q <= '0;
          en_q  <= 1'b0;
        end else if (wr) begin
          if (rbus_ovl_wstrb[3*c]) roi_q <= rbus_ovl_wdata[17*c+:8];
          if (rbus_ovl_wstrb[3*c+2]) en_q <= rbus_ovl_wdata[17*c+16];
        end
      end

      assign fv_table[9*(2*NENTRY*c+i)+:9] = {en_q, roi_q};
    end
  end

  always_ff @(posedge clk_sys) fv_raddr_q <= apb_paddr;

  logic [2*9-1:0] fv_rentry;  // entry at the read address of each chip

  always_comb begin
    fv_rentry = '0;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 2 * NENTRY; i++) begin
        if (fv_raddr_q[10*c+:10] == 10'((i < NENTRY) ? OVL_WORD + i : ISO_WORD + i - NENTRY)) begin
          fv_rentry[9*c+:9] = fv_table[9*(2*NENTRY*c+i)+:9];
        end
      end
    end
  end

  // EDGE CANDIDATES
  // Candidate j of chip c at 24c + j, numbered as the edge candidates of
  // the unit, with the pT and region of its word and its validity.
  function automatic int edge_link(int x, int k);
    case (k)
      0: return (x == 0) ? 0 : HB - 1;
      1: return (x == 0) ? HB : NB - 1;
      2: return (x == 0) ? NB : NB + HE - 1;
      default: return (x == 0) ? NB + HE : NB + NE - 1;
    endcase
  endfunction

  function automatic int slots(int k);
    return (k < 2) ? 2 : 4;
  endfunction

  function automatic int first(int k);
    return (k < 2) ? 2 * k : 4 + 4 * (k - 2);
  endfunction

  logic [2*24*4-1:0] fv_pt;
  logic [2*24*8-1:0] fv_roi;
  logic [  2*24-1:0] fv_valid;

  for (genvar c = 0; c < 2; c++) begin : g_cand_chip
    for (genvar x = 0; x < 2; x++) begin : g_cand_end
      for (genvar k = 0; k < 4; k++) begin : g_cand_bound
        localparam int LINK = edge_link(x, k);
        for (genvar s = 0; s < slots(k); s++) begin : g_cand_slot
          localparam int J = 24 * c + 12 * x + first(k) + s;
          wire [15:0] word;
          if (LINK < NB) begin : g_barrel
            assign word = lnk_rd_cand_b[32*NB*c+32*LINK+16*s+:16];
          end else begin : g_endcap
            assign word = lnk_rd_cand_e[64*NE*c+64*(LINK-NB)+16*s+:16];
          end
          assign fv_pt[4*J+:4] = word[11:8];
          assign fv_roi[8*J+:8] = word[7:0];
          assign fv_valid[J] = word[11:8] != 4'd0 && dec_admit_q[24*c+LINK] && lnk_frame_pass[24*c+LINK];
        end
      end
    end
  end

  // A link's slot is read for the whole crossing with no register, and
  // holds its frame until the last slice of the sorter has taken it, so the
  // pT of every edge candidate stays as in cycle 0 up to cycle 3 at least.
  logic [2*24*4-1:0] fv_pt_q;

  always_ff @(posedge clk_sys) fv_pt_q <= fv_pt;

  always_comb begin
    if (fv_run_q && fv_phase_q >= 4'd1 && fv_phase_q <= 4'd3) assume (fv_pt == fv_pt_q);
  end

  // THE PAIRWISE RULES, CYCLE 0
  // Index of candidate s of boundary k of end x on chip c, and of entry e
  // of that boundary in the overlap (iso 0) or isolation (iso 1) table.
  function automatic int cand_index(int c, int x, int k, int s);
    return 24 * c + 12 * x + first(k) + s;
  endfunction

  function automatic int entry_index(int c, int iso, int x, int k, int e);
    return 2 * NENTRY * c + NENTRY * iso + PAIRS * (4 * x + k) + e;
  endfunction

  wire [2*24-1:0] fv_rule_veto;
  wire [2*24-1:0] fv_rule_iso;
  wire [24*4-1:0] fv_pair;  // chip 0 candidate j with facing slot t, at 4j + t

  // Chip c at end x faces chip 1 - c at end 1 - x. For every pair that an
  // entry enabled on both chips forms, the candidate of chip c loses to a
  // valid partner of higher pT, or of equal pT when chip c's candidate is
  // at the upper end. It is not isolated next to a valid partner of pT at
  // least the partner chip's ISO_PT_MIN.
  for (genvar c = 0; c < 2; c++) begin : g_rule_chip
    for (genvar x = 0; x < 2; x++) begin : g_rule_end
      for (genvar k = 0; k < 4; k++) begin : g_rule_bound
        for (genvar s = 0; s < slots(k); s++) begin : g_ours
          localparam int OURS = cand_index(c, x, k, s);
          wire [3:0] pt_ours = fv_pt[4*OURS+:4];
          wire [slots(k)*PAIRS-1:0] lose;
          wire [slots(k)*PAIRS-1:0] near;
          wire [slots(k)*PAIRS-1:0] paired;

          for (genvar t = 0; t < slots(k); t++) begin : g_theirs
            localparam int THEIRS = cand_index(1 - c, 1 - x, k, t);
            wire [3:0] pt_theirs = fv_pt[4*THEIRS+:4];

            for (genvar e = 0; e < PAIRS; e++) begin : g_entry
              localparam int OVL_OURS = entry_index(c, 0, x, k, e);
              localparam int OVL_THEIRS = entry_index(1 - c, 0, 1 - x, k, e);
              localparam int ISO_OURS = entry_index(c, 1, x, k, e);
              localparam int ISO_THEIRS = entry_index(1 - c, 1, 1 - x, k, e);
              wire ovl_pair = fv_table[9*OVL_OURS+8] && fv_roi[8*OURS+:8] == fv_table[9*OVL_OURS+:8] &&
                  fv_table[9*OVL_THEIRS+8] && fv_roi[8*THEIRS+:8] == fv_table[9*OVL_THEIRS+:8] &&
                  fv_valid[THEIRS];
              wire iso_pair = fv_table[9*ISO_OURS+8] && fv_roi[8*OURS+:8] == fv_table[9*ISO_OURS+:8] &&
                  fv_table[9*ISO_THEIRS+8] && fv_roi[8*THEIRS+:8] == fv_table[9*ISO_THEIRS+:8] &&
                  fv_valid[THEIRS];

              assign lose[PAIRS*t+e] = ovl_pair &&
                  (pt_theirs > pt_ours || (pt_theirs == pt_ours && x == 1));
              assign near[PAIRS*t+e] = iso_pair && pt_theirs >= cfg_iso_pt_min[4*(1-c)+:4];
              assign paired[PAIRS*t+e] = ovl_pair && fv_valid[OURS];
            end

            if (c == 0) begin : g_pair
              assign fv_pair[4*OURS+t] = |paired[PAIRS*t+:PAIRS];
            end
          end

          if (c == 0 && slots(k) < 4) begin : g_pair_pad
            assign fv_pair[4*OURS+slots(k)+:4-slots(k)] = '0;
          end

          assign fv_rule_veto[OURS] = |lose;
          assign fv_rule_iso[OURS]  = |near;
        end
      end
    end
  end

  logic fv_xing_q = 1'b0;  // cycle 0 of the current crossing was seen
  logic [2*24-1:0] fv_valid_q;
  logic [2*24-1:0] fv_rule_veto_q;
  logic [2*24-1:0] fv_rule_iso_q;
  logic [24*4-1:0] fv_pair_q;
  logic [2*2-1:0] fv_play_q;  // played edge links of each chip and end

  wire fv_cycle0 = fv_run_q && fv_phase_q == 4'd0;

  always_ff @(posedge clk_sys) begin
    if (fv_cycle0) begin
      fv_xing_q <= 1'b1;
      fv_valid_q <= fv_valid;
      fv_rule_veto_q <= fv_rule_veto;
      fv_rule_iso_q <= fv_rule_iso;
      fv_pair_q <= fv_pair;
      fv_play_q <= spy_play_edge;
    end
  end

  // RESULTS, CYCLE 4
  // The results of a crossing are checked in its cycle 4. The checkers show
  // that they are held from edge 4 to edge 4 of the next crossing.
  wire  fv_check = fv_run_q && fv_phase_q == 4'd4 && fv_xing_q;
  logic fv_pair_ok;
  logic fv_veto_ok;
  logic fv_iso_ok;
  logic fv_played_ok;

  always_comb begin
    fv_pair_ok = 1'b1;
    fv_veto_ok = 1'b1;
    fv_iso_ok  = 1'b1;
    fv_played_ok = 1'b1;
    for (int c = 0; c < 2; c++) begin
      for (int x = 0; x < 2; x++) begin
        if (xch_used[2*c+x] && xch_played[2*c+x] != fv_play_q[2*(1-c)+1-x]) fv_played_ok = 1'b0;
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int x = 0; x < 2; x++) begin
        for (int j = 12 * x; j < 12 * x + 12; j++) begin
          if (xch_used[2*c+x] && fv_valid_q[24*c+j]) begin
            if (xch_veto[24*c+j] != fv_rule_veto_q[24*c+j]) fv_veto_ok = 1'b0;
            if (xch_not_iso[24*c+j] != fv_rule_iso_q[24*c+j]) fv_iso_ok = 1'b0;
          end
        end
      end
    end
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < 4; k++) begin
        for (int s = 0; s < slots(k); s++) begin
          for (int t = 0; t < slots(k); t++) begin
            int j;
            int j_far;
            j = 12 * x + first(k) + s;
            j_far = 12 * (1 - x) + first(k) + t;
            if (xch_used[x] && xch_used[2+1-x] && fv_pair_q[4*j+t] &&
                !xch_veto[j] && !xch_veto[24+j_far]) begin
              fv_pair_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // PROPERTIES
  // Every pair of valid candidates that an entry enabled on both chips forms
  // across a used end has at least one member vetoed, and each chip's veto
  // and isolation mark of a valid edge candidate follow the pairwise rules
  // whenever its own word of that end is good.
  a_pair_vetoed :
  assert property (@(posedge clk_sys) !fv_check || fv_pair_ok);
  a_veto_rule :
  assert property (@(posedge clk_sys) !fv_check || fv_veto_ok);
  a_iso_rule :
  assert property (@(posedge clk_sys) !fv_check || fv_iso_ok);

  // A used word shows the played bit of the facing end of the other chip in
  // the same crossing.
  a_played_rule :
  assert property (@(posedge clk_sys) !fv_check || fv_played_ok);

  // The table read-back gives the entry at the word address of the edge
  // before.
  a_read_back :
  assert property (@(posedge clk_sys)
                   rbus_xch_rdata[0+:32] == {15'd0, fv_rentry[8], 8'd0, fv_rentry[7:0]} &&
                   rbus_xch_rdata[32+:32] == {15'd0, fv_rentry[17], 8'd0, fv_rentry[16:9]});

  // HELPER INVARIANTS
  // Registers that the units and their checkers load at the same edges from
  // the same inputs, and the tables of both models. With these, every
  // property is inductive within one crossing.
  a_phase :
  assert property (@(posedge clk_sys) fv_phase_q <= 4'd10 && (fv_run_q || fv_phase_q == 4'd0));
  a_xing :
  assert property (@(posedge clk_sys) !fv_xing_q || fv_run_q);
  a_tables :
  assert property (@(posedge clk_sys)
                   fv_table == {u_chip1.xch_table[NENTRY*2*9-1:0], u_chip0.xch_table[NENTRY*2*9-1:0]});
  // A crossing sets the enables and the first-crossing flag, and the
  // captures, which are not reset, are equal from the first crossing on.
  a_state_0 :
  assert property (@(posedge clk_sys)
                   u_chip0.xch_en_q == u_chk0.en_a_q && u_chip0.xch_seen_q == u_chk0.seen_q &&
                   u_chip0.xch_first_q == u_chk0.first_q && (fv_run_q || !u_chk0.seen_q) &&
                   (u_chk0.seen_q || (u_chk0.en_a_q == 2'b00 && !u_chk0.first_q)) &&
                   (fv_phase_q != 4'd3 || !u_chk0.seen_q ||
                    (u_chip0.g_end[0].cap_a_q == u_chk0.g_end[0].cap3_q &&
                     u_chip0.g_end[1].cap_a_q == u_chk0.g_end[1].cap3_q)));
  a_state_1 :
  assert property (@(posedge clk_sys)
                   u_chip1.xch_en_q == u_chk1.en_a_q && u_chip1.xch_seen_q == u_chk1.seen_q &&
                   u_chip1.xch_first_q == u_chk1.first_q && (fv_run_q || !u_chk1.seen_q) &&
                   (u_chk1.seen_q || (u_chk1.en_a_q == 2'b00 && !u_chk1.first_q)) &&
                   (fv_phase_q != 4'd3 || !u_chk1.seen_q ||
                    (u_chip1.g_end[0].cap_a_q == u_chk1.g_end[0].cap3_q &&
                     u_chip1.g_end[1].cap_a_q == u_chk1.g_end[1].cap3_q)));

  // REACH
  // Both ends of both chips used in one crossing, with a veto and a mark on
  // each chip, and a played word used on each chip.
  c_all_used :
  cover property (@(posedge clk_sys)
                  fv_check && xch_used == 4'hF && xch_veto[0+:24] != '0 && xch_veto[24+:24] != '0 &&
                  xch_not_iso[0+:24] != '0 && xch_not_iso[24+:24] != '0);
  c_played_used :
  cover property (@(posedge clk_sys)
                  fv_check && xch_used == 4'hF && xch_played[0+:2] != '0 && xch_played[2+:2] != '0);

endmodule
