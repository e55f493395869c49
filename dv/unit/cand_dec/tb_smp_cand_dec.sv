`timescale 1ps / 1fs
module tb_smp_cand_dec #(
    parameter int NUM_BARREL = 32,
    parameter int NUM_ENDCAP = 72,
    parameter int SEED = 1
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam int NCAND = 2 * NUM_BARREL + 4 * NUM_ENDCAP;
  localparam int KPS = NCAND / 4;
  localparam int IDX_W = (NCAND > 256) ? 9 : (NCAND > 128) ? 8 : (NCAND > 64) ? 7 : 6;
  localparam int REC_W = 17 + IDX_W;
  localparam int SLICE_START = (NUM_BARREL == 32) ? 1 : 2;  // cycle of the slice 0 keys
  localparam int FIRST = SLICE_START + 1;  // slice 0 on the output
  localparam int XCH_FIRST = 4;  // first cycle of the cross-chip vetoes
  localparam int RANDOM_XINGS = 300;
  localparam int MAX_CYCLES = 8000;
  localparam string NAME = (NUM_BARREL == 32) ? "cand_dec large" : "cand_dec small";

  logic clk;
  logic rst_n = 1'b0;
  logic [3:0] tim_phase = '0;
  logic tim_run = 1'b0;
  logic [32*NUM_BARREL-1:0] lnk_rd_cand_b = '0;
  logic [64*NUM_ENDCAP-1:0] lnk_rd_cand_e = '0;
  logic [NL-1:0] lnk_ok = '0;
  logic [NL-1:0] lnk_frame_good = '0;
  logic [NCAND-1:0] ovl_veto = '0;
  logic [NCAND-1:0] ovl_not_iso = '0;
  logic [23:0] xch_veto = '0;
  logic [23:0] xch_not_iso = '0;
  wire [NL-1:0] dec_admit_q;
  wire [KPS*REC_W-1:0] dec_slice_rec_q;
  wire [KPS-1:0] dec_slice_rem_q;
  wire [NL-1:0] dec_used_q;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_cand_dec #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys        (clk),
      .rst_sys_n      (rst_n),
      .tim_phase      (tim_phase),
      .tim_run        (tim_run),
      .lnk_rd_cand_b  (lnk_rd_cand_b),
      .lnk_rd_cand_e  (lnk_rd_cand_e),
      .lnk_ok         (lnk_ok),
      .lnk_frame_good (lnk_frame_good),
      .ovl_veto       (ovl_veto),
      .ovl_not_iso    (ovl_not_iso),
      .xch_veto       (xch_veto),
      .xch_not_iso    (xch_not_iso),
      .dec_admit_q    (dec_admit_q),
      .dec_slice_rec_q(dec_slice_rec_q),
      .dec_slice_rem_q(dec_slice_rem_q),
      .dec_used_q     (dec_used_q)
  );

  // CROSSING STIMULUS
  logic [15:0] cand_word[NCAND];
  logic [NL-1:0] xing_ok;
  logic [NL-1:0] xing_good;
  logic [NCAND-1:0] xing_veto;
  logic [NCAND-1:0] xing_not_iso;
  logic [23:0] xing_xch_veto;
  logic [23:0] xing_xch_not_iso;
  logic [NL-1:0] prev_used;
  bit prev_used_valid = 1'b0;
  int cycle = 0;
  int records_checked = 0;
  int valid_seen = 0;
  int not_iso_seen = 0;
  int xch_vetoed_seen = 0;  // edge candidates dropped by the exchange alone
  int xch_marked_seen = 0;  // and marked by it alone
  int removed_seen = 0;
  string step_name = "reset";

  task automatic fail(input string reason);
    $display("FAIL: %s %s (%s)", NAME, reason, step_name);
    $fatal(1);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) fail("watchdog");
    end
  end

  // REFERENCE
  // The slice tables of the specification, barrel links then endcap links of
  // slice k in the order listed, each link with its slots in order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void push_range(ref int links[$], input int first, input int last);
    for (int l = first; l <= last; l++) links.push_back(l);
  endfunction

  function automatic void slice_links(input int k, output int links[$]);
    links = {};
    if (NUM_BARREL == 32) begin
      case (k)
        0: begin
          push_range(links, 1, 8);
          push_range(links, 33, 50);
        end
        1: begin
          push_range(links, 9, 14);
          push_range(links, 17, 18);
          push_range(links, 51, 66);
          push_range(links, 69, 70);
        end
        2: begin
          push_range(links, 19, 26);
          push_range(links, 71, 88);
        end
        default: begin
          push_range(links, 27, 30);
          links.push_back(0);
          push_range(links, 15, 16);
          links.push_back(31);
          push_range(links, 89, 102);
          links.push_back(32);
          push_range(links, 67, 68);
          links.push_back(103);
        end
      endcase
    end else begin
      case (k)
        0: begin
          push_range(links, 1, 2);
          push_range(links, 9, 12);
        end
        1: begin
          push_range(links, 5, 6);
          push_range(links, 13, 14);
          push_range(links, 17, 18);
        end
        2: begin
          links.push_back(0);
          links.push_back(3);
          push_range(links, 19, 22);
        end
        default: begin
          links.push_back(4);
          links.push_back(7);
          links.push_back(8);
          push_range(links, 15, 16);
          links.push_back(23);
        end
      endcase
    end
  endfunction

  function automatic void slice_cands(input int k, output int cands[$]);
    int links[$];
    int index;
    cands = {};
    slice_links(k, links);
    foreach (links[i]) begin
      if (links[i] < NUM_BARREL) begin
        for (int s = 0; s < 2; s++) cands.push_back(2 * links[i] + s);
      end else begin
        index = 2 * NUM_BARREL + 4 * (links[i] - NUM_BARREL);
        for (int s = 0; s < 4; s++) cands.push_back(index + s);
      end
    end
  endfunction

  // Edge candidate j = 12 * end + {0, 2, 4, 8}[k] + slot of the edge link of
  // boundary k, -1 for a candidate of another link.
  function automatic int edge_of(int cand);
    int hb = NUM_BARREL / 2;
    int he = NUM_ENDCAP / 2;
    int edge_links[2][4] = '{
        '{0, hb, NUM_BARREL, NUM_BARREL + he},
        '{hb - 1, NUM_BARREL - 1, NUM_BARREL + he - 1, NL - 1}
    };
    int base[4] = '{0, 2, 4, 8};
    int link = link_of(cand);
    int slot = (link < NUM_BARREL) ? cand - 2 * link :
        cand - 2 * NUM_BARREL - 4 * (link - NUM_BARREL);
    for (int x = 0; x < 2; x++) begin
      for (int k = 0; k < 4; k++) if (edge_links[x][k] == link) return 12 * x + base[k] + slot;
    end
    return -1;
  endfunction

  function automatic int link_of(int cand);
    int link;
    link = -1;
    for (int l = 0; l < NL; l++) begin
      if (l < NUM_BARREL && cand >= 2 * l && cand < 2 * l + 2) link = l;
      if (l >= NUM_BARREL && cand >= 2 * NUM_BARREL + 4 * (l - NUM_BARREL) &&
          cand < 2 * NUM_BARREL + 4 * (l - NUM_BARREL) + 4)
        link = l;
    end
    return link;
  endfunction

  function automatic logic [REC_W-1:0] record(int cand);
    logic [15:0] word;
    logic [8:0] index;
    int link;
    int j;
    logic veto;
    logic not_iso;
    word = cand_word[cand];
    link = link_of(cand);
    index = 9'(cand);
    j = edge_of(cand);
    veto = xing_veto[cand] || (j >= 0 && xing_xch_veto[j]);
    not_iso = xing_not_iso[cand] || (j >= 0 && xing_xch_not_iso[j]);
    if (word[11:8] == 0 || !xing_ok[link] || !xing_good[link] || veto) return '0;
    return {word[11:8], ~index[IDX_W-1:0], not_iso, word[15:12], word[7:0]};
  endfunction

  // A removal is a candidate that would be valid and is vetoed.
  function automatic logic removed(int cand);
    int link = link_of(cand);
    int j = edge_of(cand);
    logic veto = xing_veto[cand] || (j >= 0 && xing_xch_veto[j]);
    return cand_word[cand][11:8] != 0 && xing_ok[link] && xing_good[link] && veto;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NCAND-1:0] random_cands();
    logic [NCAND-1:0] bits;
    foreach (bits[c]) bits[c] = 1'($urandom);
    return bits;
  endfunction

  function automatic logic [23:0] random_edges();
    return 24'($urandom);
  endfunction

  // Three in four links are set.
  function automatic logic [NL-1:0] mostly_set();
    logic [NL-1:0] bits;
    foreach (bits[l]) bits[l] = $urandom_range(3) != 0;
    return bits;
  endfunction

  // CYCLE STEP
  task automatic step();
    @(posedge clk);
    #200;
  endtask

  task automatic check_slice(input int k);
    int cands[$];
    logic [REC_W-1:0] want;
    slice_cands(k, cands);
    if (cands.size() != KPS) fail($sformatf("slice %0d has %0d candidates", k, cands.size()));
    for (int p = 0; p < KPS; p++) begin
      int j = edge_of(cands[p]);
      want = record(cands[p]);
      records_checked++;
      if (want != 0) valid_seen++;
      if (want[12]) not_iso_seen++;
      if (j >= 0 && want == 0 && xing_xch_veto[j] && !xing_veto[cands[p]] &&
          cand_word[cands[p]][11:8] != 0 && xing_ok[link_of(cands[p])] &&
          xing_good[link_of(cands[p])])
        xch_vetoed_seen++;
      if (j >= 0 && want[12] && !xing_not_iso[cands[p]]) xch_marked_seen++;
      if (dec_slice_rec_q[REC_W*p+:REC_W] !== want) begin
        fail($sformatf("slice %0d position %0d (candidate %0d): record %h, expected %h", k, p,
                       cands[p], dec_slice_rec_q[REC_W*p+:REC_W], want));
      end
      if (removed(cands[p])) removed_seen++;
      if (dec_slice_rem_q[p] !== removed(cands[p])) begin
        fail($sformatf("slice %0d position %0d (candidate %0d): removed %b, expected %b", k, p,
                       cands[p], dec_slice_rem_q[p], removed(cands[p])));
      end
    end
  endtask

  task automatic check_used(input logic [NL-1:0] want, input int phase);
    if (dec_used_q !== want) begin
      fail($sformatf("cycle %0d: used links %h, expected %h", phase, dec_used_q, want));
    end
  endtask

  // One crossing, starting with cycle 10 of the one before. Admission is
  // presented in that cycle 10 only and is noise in every other cycle, so a
  // use of lnk_ok outside the end-of-cycle-10 sample shows. Slots change at
  // the strobe edge, frame_good at the end of cycle 0. The overlap veto and
  // the isolation marks are only defined in cycles 1 to SLICE_START + 3, and
  // the cross-chip ones from cycle 4, so other cycles get noise.
  task automatic crossing();
    step();
    tim_phase = 4'd10;
    lnk_ok = xing_ok;
    #10;
    if (prev_used_valid) check_used(prev_used, 10);
    step();
    tim_phase = 4'd0;
    for (int c = 0; c < NCAND; c++) begin
      if (c < 2 * NUM_BARREL) lnk_rd_cand_b[16*c+:16] = cand_word[c];
      else lnk_rd_cand_e[16*(c-2*NUM_BARREL)+:16] = cand_word[c];
    end
    lnk_ok = mostly_set();
    ovl_veto = random_cands();
    ovl_not_iso = random_cands();
    xch_veto = random_edges();
    xch_not_iso = random_edges();
    #10;
    if (dec_admit_q !== xing_ok) fail($sformatf("admission %h, expected %h", dec_admit_q, xing_ok));
    if (prev_used_valid) check_used(prev_used, 0);
    for (int phase = 1; phase < 10; phase++) begin
      step();
      tim_phase = phase[3:0];
      lnk_ok = mostly_set();
      if (phase == 1) lnk_frame_good = xing_good;
      ovl_veto = (phase < FIRST + 3) ? xing_veto : random_cands();
      ovl_not_iso = (phase < FIRST + 3) ? xing_not_iso : random_cands();
      xch_veto = (phase >= XCH_FIRST) ? xing_xch_veto : random_edges();
      xch_not_iso = (phase >= XCH_FIRST) ? xing_xch_not_iso : random_edges();
      #10;
      if (dec_admit_q !== xing_ok) fail($sformatf("cycle %0d: admission changed", phase));
      if (phase >= FIRST && phase < FIRST + 4) check_slice(phase - FIRST);
      if (phase == 1 && prev_used_valid) check_used(prev_used, 1);
      if (phase >= 2) check_used(xing_ok & xing_good, phase);
    end
    prev_used = xing_ok & xing_good;
    prev_used_valid = 1'b1;
  endtask

  task automatic random_crossing(input int zero_pt_in_16);
    foreach (cand_word[c]) begin
      cand_word[c] = 16'($urandom);
      if ($urandom_range(15) < zero_pt_in_16) cand_word[c][11:8] = 4'd0;
    end
    xing_ok = mostly_set();
    xing_good = mostly_set();
    xing_veto = random_cands() & random_cands();
    xing_not_iso = random_cands();
    xing_xch_veto = random_edges() & random_edges();
    xing_xch_not_iso = random_edges();
    crossing();
  endtask

  initial begin
    void'($urandom(SEED));
    repeat (3) @(posedge clk);
    #200;
    rst_n = 1'b1;
    step();
    tim_run = 1'b1;

    // INDEX AND SLICE MAPPING
    // Every candidate is valid and carries its own index in roi and flags.
    step_name = "index map";
    foreach (cand_word[c]) cand_word[c] = {c[11:8] ^ 4'h5, 4'(c % 15 + 1), c[7:0]};
    xing_ok = '1;
    xing_good = '1;
    xing_veto = '0;
    xing_not_iso = '0;
    xing_xch_veto = '0;
    xing_xch_not_iso = '0;
    crossing();
    crossing();

    // CROSS-CHIP VETO AND MARKS
    // Each bit drops or marks exactly its edge candidate.
    step_name = "cross-chip vetoes";
    xing_xch_veto = '1;
    crossing();
    xing_xch_veto = 24'h5A_C3_96;
    crossing();
    xing_xch_veto = '0;
    step_name = "cross-chip marks";
    xing_xch_not_iso = '1;
    crossing();
    xing_xch_not_iso = 24'hA5_3C_69;
    crossing();
    step_name = "cross-chip veto and mark together";
    xing_xch_veto = 24'h0F_0F_0F;
    xing_xch_not_iso = 24'h33_33_33;
    crossing();
    xing_xch_veto = '0;
    xing_xch_not_iso = '0;

    // ISOLATION MARKS
    // The mark of a valid candidate is its own bit, and a dropped candidate
    // keeps an all-zero record whatever its mark.
    step_name = "isolation marks";
    xing_not_iso = '1;
    crossing();
    for (int c = 0; c < NCAND; c++) xing_not_iso[c] = (c % 3 == 1);
    crossing();
    step_name = "isolation marks of dropped candidates";
    xing_not_iso = '1;
    for (int l = 0; l < NL; l += 2) xing_ok[l] = 1'b0;
    for (int l = 1; l < NL; l += 4) xing_good[l] = 1'b0;
    for (int c = 0; c < NCAND; c += 3) xing_veto[c] = 1'b1;
    crossing();
    xing_ok = '1;
    xing_good = '1;
    xing_veto = '0;
    xing_not_iso = '0;

    // MASK, BAD FRAME AND VETO
    // Each drops exactly the candidates it names.
    step_name = "masked links";
    xing_ok = '1;
    for (int l = 0; l < NL; l += 3) xing_ok[l] = 1'b0;
    crossing();
    step_name = "bad frames";
    xing_ok = '1;
    xing_good = '1;
    for (int l = 1; l < NL; l += 4) xing_good[l] = 1'b0;
    crossing();
    step_name = "vetoed candidates";
    xing_good = '1;
    for (int c = 0; c < NCAND; c += 5) xing_veto[c] = 1'b1;
    crossing();
    step_name = "pt zero";
    xing_veto = '0;
    foreach (cand_word[c]) if (c % 2 == 1) cand_word[c][11:8] = 4'd0;
    crossing();

    // RANDOM CROSSINGS
    step_name = "random";
    for (int x = 0; x < RANDOM_XINGS; x++) random_crossing(x % 8);

    // RESET IN MID-TRAFFIC
    // The used-link register is only loaded in cycle 1, so it is checked from
    // the first crossing after the reset on.
    step_name = "reset";
    step();
    tim_phase = 4'd3;
    #300;
    rst_n = 1'b0;
    #3000;
    tim_run = 1'b0;
    tim_phase = 4'd0;
    @(posedge clk);
    #200;
    rst_n = 1'b1;
    step();
    tim_run = 1'b1;
    prev_used_valid = 1'b0;
    for (int x = 0; x < 5; x++) random_crossing(4);

    if (valid_seen < RANDOM_XINGS * KPS) fail($sformatf("only %0d valid records", valid_seen));
    if (not_iso_seen < valid_seen / 4) fail($sformatf("only %0d records not isolated", not_iso_seen));
    if (xch_vetoed_seen < 24 || xch_marked_seen < 24)
      fail($sformatf("only %0d cross-chip vetoes and %0d marks seen", xch_vetoed_seen,
                     xch_marked_seen));
    if (removed_seen < valid_seen / 8) fail($sformatf("only %0d records removed", removed_seen));
    $display("%s: %0d records checked, %0d valid, %0d not isolated, %0d removed", NAME,
             records_checked, valid_seen, not_iso_seen, removed_seen);
    $display("%s: %0d edge candidates vetoed and %0d marked by the exchange alone", NAME,
             xch_vetoed_seen, xch_marked_seen);
    $display("PASS: %s", NAME);
    $finish(0);
  end

endmodule
