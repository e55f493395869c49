`timescale 1ps / 1fs
module tb_smp_overlap #(
    parameter int NUM_BARREL = 32,
    parameter int NUM_ENDCAP = 72,
    parameter int SEED = 1
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam int NCAND = 2 * NUM_BARREL + 4 * NUM_ENDCAP;
  localparam int NBOUND = NUM_BARREL + 2 * NUM_ENDCAP;
  localparam int PAIRS = 2;
  localparam int ISO_PAIRS = 2;
  localparam int ISO_SELF = 2;
  localparam int NENTRY = NBOUND * PAIRS;
  localparam int NISO = NBOUND * ISO_PAIRS;
  localparam int NSELF = 2 * ISO_SELF;  // barrel entries, then endcap
  localparam int SELF_WORD = 512;  // same-link table at 0x800 inside the isolation region
  localparam int HB = NUM_BARREL / 2;
  localparam int HE = NUM_ENDCAP / 2;
  localparam int NBS = NUM_BARREL / 4;  // barrel links per slice
  localparam int NES = NUM_ENDCAP / 4;
  localparam int RANDOM_XINGS = 400;
  localparam int MAX_CYCLES = 90000;
  localparam string NAME = (NUM_BARREL == 32) ? "overlap large" : "overlap small";

  logic clk;
  logic rst_n = 1'b0;
  logic [3:0] tim_phase = '0;
  logic tim_run = 1'b0;
  logic [32*NUM_BARREL-1:0] lnk_rd_cand_b = '0;
  logic [64*NUM_ENDCAP-1:0] lnk_rd_cand_e = '0;
  logic [NL-1:0] dec_admit_q = '0;
  logic [NL-1:0] lnk_frame_good = '0;
  logic [3:0] cfg_iso_pt_min = '0;
  wire [NCAND-1:0] ovl_veto;
  wire [NCAND-1:0] ovl_not_iso;
  logic [11:2] apb_paddr = '0;
  logic rbus_ovl_wr = 1'b0;
  logic rbus_iso_wr = 1'b0;
  logic [9:0] rbus_ovl_addr = '0;
  logic [16:0] rbus_ovl_wdata = '0;
  logic [2:0] rbus_ovl_wstrb = '1;
  wire [16:0] rbus_ovl_rdata;
  wire [16:0] rbus_iso_rdata;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_overlap #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .OVL_PAIRS (PAIRS),
      .ISO_PAIRS (ISO_PAIRS),
      .ISO_SELF  (ISO_SELF)
  ) u_dut (
      .clk_sys       (clk),
      .rst_sys_n     (rst_n),
      .tim_phase     (tim_phase),
      .tim_run       (tim_run),
      .lnk_rd_cand_b (lnk_rd_cand_b),
      .lnk_rd_cand_e (lnk_rd_cand_e),
      .dec_admit_q   (dec_admit_q),
      .lnk_frame_good(lnk_frame_good),
      .cfg_iso_pt_min(cfg_iso_pt_min),
      .ovl_veto      (ovl_veto),
      .ovl_not_iso   (ovl_not_iso),
      .apb_paddr     (apb_paddr),
      .rbus_ovl_wr   (rbus_ovl_wr),
      .rbus_iso_wr   (rbus_iso_wr),
      .rbus_ovl_addr (rbus_ovl_addr),
      .rbus_ovl_wdata(rbus_ovl_wdata),
      .rbus_ovl_wstrb(rbus_ovl_wstrb),
      .rbus_ovl_rdata(rbus_ovl_rdata),
      .rbus_iso_rdata(rbus_iso_rdata)
  );

  // MODEL STATE
  // Tables after the writes seen so far, and as seen in cycle 0 of this
  // crossing. The isolation tables are indexed by the word address of their
  // entry in the isolation region, less SELF_WORD for the same-link table.
  logic [16:0] table_now[NENTRY];
  logic [16:0] table_used[NENTRY];
  logic [16:0] iso_now[NISO];
  logic [16:0] iso_used[NISO];
  logic [16:0] self_now[NSELF];
  logic [16:0] self_used[NSELF];
  logic [3:0] pt_min_now;
  logic [3:0] pt_min_used;
  logic [15:0] cand_word[NCAND];
  logic [NL-1:0] xing_ok;
  logic [NL-1:0] xing_good;
  bit expected[NCAND];
  bit expected_iso[NCAND];
  bit marked_by_self[NCAND];
  int read_entry = 0;  // word address of the PADDR taken at the last edge
  int reads_checked = 0;
  int cycle = 0;
  int vetoes_seen = 0;
  int marks_seen = 0;
  int self_marks_seen = 0;
  int unmarked_seen = 0;
  int checks = 0;
  int iso_checks = 0;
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

  // LINKS AND BOUNDARIES
  // Integer arguments index small arrays and fields, so most of their bits
  // are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int link_of(int cand);
    return (cand < 2 * NUM_BARREL) ? cand / 2 : NUM_BARREL + (cand - 2 * NUM_BARREL) / 4;
  endfunction

  function automatic int first_cand(int link);
    return (link < NUM_BARREL) ? 2 * link : 2 * NUM_BARREL + 4 * (link - NUM_BARREL);
  endfunction

  function automatic int slots(int link);
    return (link < NUM_BARREL) ? 2 : 4;
  endfunction

  function automatic int slice_of(int link);
    return (link < NUM_BARREL) ? link / NBS : (link - NUM_BARREL) / NES;
  endfunction

  function automatic void bound_links(input int b, output int a, output int l);
    int e;
    if (b < NUM_BARREL) begin
      a = b;
      l = (b / HB) * HB + (b % HB + 1) % HB;
    end else if (b < NUM_BARREL + NUM_ENDCAP) begin
      e = b - NUM_BARREL;
      a = NUM_BARREL + e;
      l = NUM_BARREL + (e / HE) * HE + (e % HE + 1) % HE;
    end else begin
      e = b - NUM_BARREL - NUM_ENDCAP;
      a = (e / HE) * HB + (e % HE) * HB / HE;
      l = NUM_BARREL + e;
    end
  endfunction

  function automatic logic [3:0] pt_of(int c);
    return cand_word[c][11:8];
  endfunction

  function automatic logic [7:0] roi_of(int c);
    return cand_word[c][7:0];
  endfunction

  function automatic bit valid(int c);
    return (pt_of(c) != 0) && xing_ok[link_of(c)] && xing_good[link_of(c)];
  endfunction

  // A candidate that makes the other one of an isolation pair not isolated
  function automatic bit partner(int c);
    return valid(c) && pt_of(c) >= pt_min_used;
  endfunction

  // REFERENCE
  function automatic void model_veto();
    int a, l, ca, cb;
    logic [16:0] entry;
    foreach (expected[c]) expected[c] = 1'b0;
    /*verilator unroll_disable*/
    for (int b = 0; b < NBOUND; b++) begin
      bound_links(b, a, l);
      for (int e = 0; e < PAIRS; e++) begin
        entry = table_used[b*PAIRS+e];
        if (!entry[16]) continue;
        for (int i = 0; i < slots(a); i++) begin
          ca = first_cand(a) + i;
          if (!valid(ca) || cand_word[ca][7:0] != entry[7:0]) continue;
          for (int j = 0; j < slots(l); j++) begin
            cb = first_cand(l) + j;
            if (!valid(cb) || cand_word[cb][7:0] != entry[15:8]) continue;
            if (pt_of(ca) < pt_of(cb) || (pt_of(ca) == pt_of(cb) && ca > cb)) expected[ca] = 1'b1;
            else expected[cb] = 1'b1;
          end
        end
      end
    end
  endfunction

  // Every pair of an enabled entry marks each member whose other member is a
  // partner. Vetoes play no part.
  function automatic void model_iso();
    int a, l, ca, cb, ci, cj;
    logic [16:0] entry;
    foreach (expected_iso[c]) begin
      expected_iso[c]   = 1'b0;
      marked_by_self[c] = 1'b0;
    end
    /*verilator unroll_disable*/
    for (int b = 0; b < NBOUND; b++) begin
      bound_links(b, a, l);
      for (int e = 0; e < ISO_PAIRS; e++) begin
        entry = iso_used[b*ISO_PAIRS+e];
        if (!entry[16]) continue;
        for (int i = 0; i < slots(a); i++) begin
          ca = first_cand(a) + i;
          if (roi_of(ca) != entry[7:0]) continue;
          for (int j = 0; j < slots(l); j++) begin
            cb = first_cand(l) + j;
            if (roi_of(cb) != entry[15:8]) continue;
            if (partner(cb)) expected_iso[ca] = 1'b1;
            if (partner(ca)) expected_iso[cb] = 1'b1;
          end
        end
      end
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < NL; k++) begin
      for (int e = 0; e < ISO_SELF; e++) begin
        entry = self_used[((k < NUM_BARREL) ? 0 : ISO_SELF)+e];
        if (!entry[16]) continue;
        for (int i = 0; i < slots(k); i++) begin
          for (int j = 0; j < slots(k); j++) begin
            if (i == j) continue;
            ci = first_cand(k) + i;
            cj = first_cand(k) + j;
            if (!partner(cj)) continue;
            if ((roi_of(ci) == entry[7:0] && roi_of(cj) == entry[15:8]) ||
                (roi_of(ci) == entry[15:8] && roi_of(cj) == entry[7:0])) begin
              expected_iso[ci]   = 1'b1;
              marked_by_self[ci] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  // CYCLE STEP
  // Inputs change 200 ps after an edge. Table writes are applied to the
  // model at the edge that samples them, only in the bits under the mask.
  // The mask returns to all bits after every cycle. The read-back shows the
  // entry of the PADDR taken at the last edge, and PADDR moves on after the
  // edge so that a select straight from the port is seen.
  task automatic step();
    logic ovl_wr;
    logic iso_wr;
    int addr;
    logic [16:0] data;
    logic [16:0] mask;
    ovl_wr = rbus_ovl_wr;
    iso_wr = rbus_iso_wr;
    addr = int'(rbus_ovl_addr);
    data = rbus_ovl_wdata;
    mask = byte_mask(rbus_ovl_wstrb);
    read_entry = int'(apb_paddr);
    @(posedge clk);
    if (ovl_wr && rst_n && addr < NENTRY) table_now[addr] = (table_now[addr] & ~mask) | (data & mask);
    if (iso_wr && rst_n && addr < NISO) iso_now[addr] = (iso_now[addr] & ~mask) | (data & mask);
    if (iso_wr && rst_n && addr >= SELF_WORD && addr < SELF_WORD + NSELF)
      self_now[addr-SELF_WORD] = (self_now[addr-SELF_WORD] & ~mask) | (data & mask);
    #200;
    rbus_ovl_wr = 1'b0;
    rbus_iso_wr = 1'b0;
    rbus_ovl_wstrb = '1;
    apb_paddr = random_read_addr();
  endtask

  // A byte mask as the register file drives it from the APB strobes.
  function automatic logic [16:0] byte_mask(input logic [2:0] strb);
    return {strb[2], {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Word addresses near and inside the three tables, and anywhere
  function automatic logic [9:0] random_read_addr();
    case ($urandom_range(3))
      0: return 10'($urandom_range(NENTRY + 7));
      1: return 10'($urandom_range(NISO + 7));
      2: return 10'(SELF_WORD - 2 + $urandom_range(NSELF + 5));
      default: return 10'($urandom);
    endcase
  endfunction

  // Each table reads back at its own word addresses, and every other address
  // reads zero.
  task automatic check_read_back();
    logic [16:0] want_ovl;
    logic [16:0] want_iso;
    reads_checked++;
    want_ovl = (read_entry < NENTRY) ? table_now[read_entry] : '0;
    want_iso = '0;
    if (read_entry < NISO) want_iso = iso_now[read_entry];
    if (read_entry >= SELF_WORD && read_entry < SELF_WORD + NSELF)
      want_iso = self_now[read_entry-SELF_WORD];
    if (rbus_ovl_rdata !== want_ovl)
      fail($sformatf("overlap read of word %0d gave %h, expected %h", read_entry, rbus_ovl_rdata,
                     want_ovl));
    if (rbus_iso_rdata !== want_iso)
      fail($sformatf("isolation read of word %0d gave %h, expected %h", read_entry,
                     rbus_iso_rdata, want_iso));
  endtask

  // PADDR of a setup phase in this cycle, read back after the next edge
  task automatic check_read(input int addr);
    apb_paddr = addr[9:0];
    step();
    #10;
    check_read_back();
  endtask

  task automatic check_veto(input int phase);
    for (int c = 0; c < NCAND; c++) begin
      if (!valid(c)) continue;
      checks++;
      if (ovl_veto[c] !== expected[c]) begin
        fail($sformatf("cycle %0d: candidate %0d (link %0d, pt %0d, roi %0d) veto %b, expected %b",
                       phase, c, link_of(c), pt_of(c), cand_word[c][7:0], ovl_veto[c],
                       expected[c]));
      end
    end
  endtask

  // The mark of a candidate that is not valid has no meaning.
  task automatic check_iso(input int phase);
    for (int c = 0; c < NCAND; c++) begin
      if (!valid(c)) continue;
      iso_checks++;
      if (ovl_not_iso[c] !== expected_iso[c]) begin
        fail($sformatf(
             "cycle %0d: candidate %0d (link %0d, pt %0d, roi %0d, ISO_PT_MIN %0d) not isolated %b, expected %b",
             phase, c, link_of(c), pt_of(c), roi_of(c), pt_min_used, ovl_not_iso[c],
             expected_iso[c]));
      end
    end
  endtask

  // One crossing. The candidate words and link status are presented at the
  // strobe edge, frame_good at the end of cycle 0. A table write can be
  // placed in any cycle, to the overlap table or to the isolation region.
  // A new ISO_PT_MIN can arrive in any cycle, as the register file stores
  // it at the edge that starts its completing cycle. PADDR moves in every
  // cycle, and the read-back is checked in every cycle.
  task automatic crossing(input logic [NL-1:0] good, input int write_cycle = -1,
                          input int write_addr = 0, input logic [16:0] write_data = '0,
                          input logic [2:0] write_strb = 3'b111, input bit write_iso = 1'b0,
                          input int pt_min_cycle = -1, input logic [3:0] pt_min = '0);
    step();
    tim_phase = 4'd0;
    for (int c = 0; c < NCAND; c++) begin
      if (c < 2 * NUM_BARREL) lnk_rd_cand_b[16*c+:16] = cand_word[c];
      else lnk_rd_cand_e[16*(c-2*NUM_BARREL)+:16] = cand_word[c];
    end
    dec_admit_q = xing_ok;
    /*verilator unroll_disable*/
    for (int phase = 0; phase < 11; phase++) begin
      if (phase > 0) begin
        step();
        tim_phase = phase[3:0];
      end
      if (phase == pt_min_cycle) begin
        cfg_iso_pt_min = pt_min;
        pt_min_now = pt_min;
      end
      if (phase == 0) begin
        table_used = table_now;
        iso_used = iso_now;
        self_used = self_now;
        pt_min_used = pt_min_now;
      end
      if (phase == 1) begin
        lnk_frame_good = good;
        xing_good = good;
        model_veto();
        model_iso();
      end
      #10;
      if (phase >= 1 && phase <= 4) begin
        check_veto(phase);
        check_iso(phase);
      end
      if (phase == 4) begin
        foreach (expected[c]) vetoes_seen += int'(expected[c] && valid(c));
        foreach (expected_iso[c]) begin
          if (!valid(c)) continue;
          marks_seen += int'(expected_iso[c]);
          self_marks_seen += int'(marked_by_self[c]);
          unmarked_seen += int'(!expected_iso[c]);
        end
      end
      check_read_back();
      apb_paddr = random_read_addr();
      if (phase == write_cycle) begin
        rbus_ovl_wr = !write_iso;
        rbus_iso_wr = write_iso;
        rbus_ovl_addr = write_addr[9:0];
        rbus_ovl_wdata = write_data;
        rbus_ovl_wstrb = write_strb;
        // Now and then the read-back of the entry under write
        if ($urandom_range(1) == 0) apb_paddr = write_addr[9:0];
      end
    end
  endtask

  task automatic clear_cands();
    foreach (cand_word[c]) cand_word[c] = '0;
  endtask

  task automatic clear_table();
    for (int n = 0; n < NENTRY; n++) crossing('1, 5, n, '0);
  endtask

  task automatic set_cand(input int link, input int slot, input int pt, input int roi);
    cand_word[first_cand(link)+slot] = {4'($urandom), pt[3:0], roi[7:0]};
  endtask

  task automatic write_entry(input int b, input int e, input logic en, input int roi_a,
                             input int roi_b);
    crossing('1, 6, b * PAIRS + e, {en, roi_b[7:0], roi_a[7:0]});
  endtask

  task automatic write_iso_entry(input int b, input int e, input logic en, input int roi_a,
                                 input int roi_b);
    crossing('1, 6, b * ISO_PAIRS + e, {en, roi_b[7:0], roi_a[7:0]}, 3'b111, 1'b1);
  endtask

  // Entry e of the same-link table of link type t (0 barrel, 1 endcap)
  task automatic write_self_entry(input int t, input int e, input logic en, input int roi_1,
                                  input int roi_2);
    crossing('1, 3, SELF_WORD + t * ISO_SELF + e, {en, roi_2[7:0], roi_1[7:0]}, 3'b111, 1'b1);
  endtask

  // Written in cycle 10, so the next crossing uses it.
  task automatic set_pt_min(input int value);
    cfg_iso_pt_min = value[3:0];
    pt_min_now = value[3:0];
  endtask

  task automatic clear_iso_tables();
    for (int n = 0; n < NISO; n++) begin
      rbus_iso_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = '0;
      step();
    end
    for (int n = 0; n < NSELF; n++) begin
      rbus_iso_wr = 1'b1;
      rbus_ovl_addr = 10'(SELF_WORD + n);
      rbus_ovl_wdata = '0;
      step();
    end
  endtask

  task automatic expect_cand(input int link, input int slot, input bit vetoed, input string what);
    int c;
    c = first_cand(link) + slot;
    if (expected[c] != vetoed) fail($sformatf("%s: model disagrees on candidate %0d", what, c));
  endtask

  task automatic expect_mark(input int link, input int slot, input bit marked, input string what);
    int c;
    c = first_cand(link) + slot;
    if (!valid(c)) fail($sformatf("%s: candidate %0d is not valid", what, c));
    if (expected_iso[c] != marked)
      fail($sformatf("%s: model disagrees on the mark of candidate %0d", what, c));
  endtask

  // Runs the crossing set up so far, then checks the model's verdict on a
  // few named candidates so that the directed case does what it claims.
  task automatic directed(input string what, input int link0, input int slot0, input bit veto0,
                          input int link1, input int slot1, input bit veto1,
                          input logic [NL-1:0] good = '1);
    step_name = what;
    crossing(good);
    expect_cand(link0, slot0, veto0, what);
    expect_cand(link1, slot1, veto1, what);
  endtask

  task automatic directed_iso(input string what, input int link0, input int slot0,
                              input bit mark0, input int link1, input int slot1, input bit mark1,
                              input logic [NL-1:0] good = '1);
    step_name = what;
    crossing(good);
    expect_mark(link0, slot0, mark0, what);
    expect_mark(link1, slot1, mark1, what);
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // STIMULUS
  // Loops that run crossings, and the boundary and link loops of the model,
  // are kept rolled. Verilator inlines the crossing task into every unrolled
  // iteration, which took the small build to hundreds of megabytes of C++.
  initial begin
    int a, l, b, s, bound_b, bound_e, t, k, kind_b[3];
    void'($urandom(SEED));
    foreach (table_now[n]) table_now[n] = '0;
    foreach (iso_now[n]) iso_now[n] = '0;
    foreach (self_now[n]) self_now[n] = '0;
    pt_min_now = '0;
    clear_cands();
    xing_ok = '1;
    xing_good = '1;

    // RESET
    repeat (3) @(posedge clk);
    #200;
    for (int n = 0; n < 1024; n += 7) check_read(n);
    rst_n = 1'b1;
    step();
    tim_run = 1'b1;

    // TABLE READ-BACK
    // Every entry of the three tables gets a random value, and writes outside
    // the tables are ignored. The read-back covers every word address.
    step_name = "table read-back";
    for (int n = 0; n < NENTRY; n++) begin
      rbus_ovl_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = 17'($urandom);
      step();
    end
    for (int n = 0; n < NISO; n++) begin
      rbus_iso_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = 17'($urandom);
      step();
    end
    for (int n = 0; n < NSELF; n++) begin
      rbus_iso_wr = 1'b1;
      rbus_ovl_addr = 10'(SELF_WORD + n);
      rbus_ovl_wdata = 17'($urandom);
      step();
    end
    for (int n = NENTRY; n < 1024; n += 13) begin
      rbus_ovl_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = '1;
      step();
    end
    for (int n = NISO; n < 1024; n += 11) begin
      if (n >= SELF_WORD && n < SELF_WORD + NSELF) continue;
      rbus_iso_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = '1;
      step();
    end
    for (int n = 0; n < 1024; n++) check_read(n);
    // Writes with byte strobes change only the bytes under them, each mask
    // on every entry in turn.
    /*verilator unroll_disable*/
    for (int m = 0; m < 8; m++) begin
      for (int n = 0; n < NENTRY; n++) begin
        rbus_ovl_wr = 1'b1;
        rbus_ovl_addr = n[9:0];
        rbus_ovl_wdata = 17'($urandom);
        rbus_ovl_wstrb = 3'(m);
        step();
      end
      for (int n = 0; n < NISO + NSELF; n++) begin
        rbus_iso_wr = 1'b1;
        rbus_ovl_addr = (n < NISO) ? n[9:0] : 10'(SELF_WORD + n - NISO);
        rbus_ovl_wdata = 17'($urandom);
        rbus_ovl_wstrb = 3'(m);
        step();
      end
      for (int n = 0; n < ((NENTRY > NISO) ? NENTRY : NISO); n++) check_read(n);
      for (int n = 0; n < NSELF; n++) check_read(SELF_WORD + n);
    end
    clear_table();
    clear_iso_tables();
    for (int n = 0; n < NENTRY; n++) check_read(n);
    for (int n = 0; n < NSELF; n++) check_read(SELF_WORD + n);

    // EVERY ENTRY OF A BOUNDARY
    // One boundary of each kind, each entry alone, with the other entry
    // holding the same regions but disabled.
    /*verilator unroll_disable*/
    for (int kind = 0; kind < 3; kind++) begin
      b = (kind == 0) ? HB - 1 : (kind == 1) ? NUM_BARREL + NUM_ENDCAP - 1 :
          NUM_BARREL + NUM_ENDCAP + HE + 1;
      bound_links(b, a, l);
      /*verilator unroll_disable*/
      for (int e = 0; e < PAIRS; e++) begin
        for (int n = 0; n < PAIRS; n++) write_entry(b, n, n == e, 10 + e, 20 + e);
        clear_cands();
        set_cand(a, 1, 5, 10 + e);
        set_cand(l, slots(l) - 1, 9, 20 + e);
        set_cand(a, 0, 3, 10 + e);
        directed($sformatf("boundary %0d entry %0d", b, e), a, 1, 1, l, slots(l) - 1, 0);
        expect_cand(a, 0, 1, "second pair of the same entry");
        // Same regions on the other entry alone, which is now disabled.
        write_entry(b, e, 1'b0, 10 + e, 20 + e);
        directed($sformatf("boundary %0d entry %0d disabled", b, e), a, 1, 0, l, slots(l) - 1,
                 0);
      end
      for (int n = 0; n < PAIRS; n++) write_entry(b, n, 1'b0, 0, 0);
    end

    // PAIRS ACROSS SLICES
    // The barrel ring closes from the last sector of a side to its first,
    // and the endcap ring crosses from slice 0 to slice 1.
    clear_cands();
    b = HB - 1;
    bound_links(b, a, l);
    if (slice_of(a) == slice_of(l)) fail("ring closing boundary is inside one slice");
    write_entry(b, 0, 1'b1, 7, 8);
    set_cand(a, 0, 12, 7);
    set_cand(l, 1, 4, 8);
    directed("barrel ring across slices", a, 0, 0, l, 1, 1);
    write_entry(b, 0, 1'b0, 0, 0);
    clear_cands();
    bound_b = NUM_BARREL + NES - 1;
    bound_links(bound_b, a, l);
    if (slice_of(a) == slice_of(l)) fail("endcap boundary is inside one slice");
    write_entry(bound_b, 1, 1'b1, 33, 44);
    set_cand(a, 3, 2, 33);
    set_cand(l, 0, 6, 44);
    directed("endcap ring across slices", a, 3, 1, l, 0, 0);
    write_entry(bound_b, 1, 1'b0, 0, 0);

    // EQUAL PT ACROSS BARREL AND ENDCAP
    // The endcap candidate has the higher index and is vetoed.
    clear_cands();
    bound_e = NUM_BARREL + NUM_ENDCAP + 2;
    bound_links(bound_e, a, l);
    write_entry(bound_e, 0, 1'b1, 90, 91);
    set_cand(a, 0, 11, 90);
    set_cand(l, 2, 11, 91);
    directed("equal pt barrel and endcap", a, 0, 0, l, 2, 1);
    write_entry(bound_e, 0, 1'b0, 0, 0);

    // EQUAL PT WHERE LINK A HAS THE HIGHER INDEX
    clear_cands();
    b = HB - 1;
    bound_links(b, a, l);
    write_entry(b, 1, 1'b1, 5, 6);
    set_cand(a, 1, 8, 5);
    set_cand(l, 0, 8, 6);
    directed("equal pt on the closing boundary", a, 1, 1, l, 0, 0);

    // A VETOED CANDIDATE STILL VETOES
    // Sectors 0, 1 and 2 of side 0: sector 1 loses to sector 2 and still
    // vetoes sector 0.
    clear_cands();
    write_entry(b, 1, 1'b0, 0, 0);
    write_entry(0, 0, 1'b1, 1, 2);
    write_entry(1, 0, 1'b1, 2, 3);
    set_cand(0, 0, 4, 1);
    set_cand(1, 1, 7, 2);
    set_cand(2, 0, 9, 3);
    directed("vetoed candidate vetoes", 0, 0, 1, 1, 1, 1);

    // A BAD FRAME DOES NOT VETO
    // Link 1 has a bad frame, so its candidate is invalid and vetoes nothing.
    directed("bad frame", 0, 0, 0, 2, 0, 0, ~(NL'(1) << 1));

    // A LINK THAT IS NOT OK DOES NOT VETO
    xing_ok = ~(NL'(1) << 2);
    directed("link not ok", 1, 1, 0, 0, 0, 1);
    xing_ok = '1;
    write_entry(0, 0, 1'b0, 0, 0);
    write_entry(1, 0, 1'b0, 0, 0);

    // TABLE WRITE IN CYCLE 0
    // A write that completes at the end of cycle 0 is used from the next
    // crossing on.
    clear_cands();
    set_cand(0, 0, 4, 1);
    set_cand(1, 0, 7, 2);
    crossing('1, 0, 0, {1'b1, 8'd2, 8'd1});
    expect_cand(0, 0, 0, "write in cycle 0, same crossing");
    crossing('1);
    expect_cand(0, 0, 1, "write in cycle 0, next crossing");
    write_entry(0, 0, 1'b0, 0, 0);

    // ISOLATION, EVERY ENTRY OF A BOUNDARY
    // One boundary of each kind, each entry alone with the other entry
    // holding the same regions but disabled. Both members of the pair mark
    // each other, and a candidate of link A in another region stays isolated.
    kind_b = '{HB - 1, NUM_BARREL + NUM_ENDCAP - 1, NUM_BARREL + NUM_ENDCAP + HE + 1};
    /*verilator unroll_disable*/
    foreach (kind_b[kind]) begin
      b = kind_b[kind];
      bound_links(b, a, l);
      /*verilator unroll_disable*/
      for (int e = 0; e < ISO_PAIRS; e++) begin
        for (int n = 0; n < ISO_PAIRS; n++) write_iso_entry(b, n, n == e, 110 + e, 120 + e);
        clear_cands();
        set_cand(a, 1, 5, 110 + e);
        set_cand(l, slots(l) - 1, 9, 120 + e);
        set_cand(a, 0, 3, 130);
        set_cand(l, 0, 3, 110 + e);
        directed_iso($sformatf("isolation boundary %0d entry %0d", b, e), a, 1, 1, l,
                     slots(l) - 1, 1);
        expect_mark(a, 0, 0, "other region of link A");
        expect_mark(l, 0, 0, "region of link A on link B");
        write_iso_entry(b, e, 1'b0, 110 + e, 120 + e);
        directed_iso($sformatf("isolation boundary %0d entry %0d disabled", b, e), a, 1, 0, l,
                     slots(l) - 1, 0);
      end
    end

    // ISO_PT_MIN ON THE CLOSING BOUNDARY
    // A pair with pt 6 and pt 1 across the closing boundary. At ISO_PT_MIN 2
    // only the candidate with pt 1 stays marked.
    b = kind_b[0];
    bound_links(b, a, l);
    for (int n = 0; n < ISO_PAIRS; n++) write_iso_entry(b, n, 1'b0, 0, 0);
    write_iso_entry(b, 1, 1'b1, 140, 141);
    clear_cands();
    set_cand(l, 0, 6, 141);
    set_cand(a, 0, 1, 140);
    directed_iso("barrel ring pair", l, 0, 1, a, 0, 1);
    set_pt_min(2);
    directed_iso("barrel ring pair, partner below ISO_PT_MIN", l, 0, 0, a, 0, 1);
    set_pt_min(0);
    write_iso_entry(b, 1, 1'b0, 0, 0);
    /*verilator unroll_disable*/
    for (int kind = 1; kind < 3; kind++) begin
      for (int n = 0; n < ISO_PAIRS; n++) write_iso_entry(kind_b[kind], n, 1'b0, 0, 0);
    end

    // SAME-LINK PAIRS
    // Each entry of each link type alone. The table of the other type holds
    // the same regions disabled, and a link of that type with the same
    // candidates stays isolated.
    /*verilator unroll_disable*/
    for (t = 0; t < 2; t++) begin
      k = (t == 0) ? 1 : NUM_BARREL + 2;
      l = (t == 0) ? NUM_BARREL + 3 : 2;
      /*verilator unroll_disable*/
      for (int e = 0; e < ISO_SELF; e++) begin
        for (int n = 0; n < ISO_SELF; n++) begin
          write_self_entry(t, n, n == e, 40 + e, 50 + e);
          write_self_entry(1 - t, n, 1'b0, 40 + e, 50 + e);
        end
        clear_cands();
        set_cand(k, 0, 6, 40 + e);
        set_cand(k, 1, 2, 50 + e);
        set_cand(l, 0, 6, 40 + e);
        set_cand(l, 1, 2, 50 + e);
        if (t == 1) begin
          // A second candidate in the first region pairs with slot 1 only.
          set_cand(k, 3, 4, 40 + e);
          set_cand(k, 2, 9, 60);
        end
        directed_iso($sformatf("same-link type %0d entry %0d", t, e), k, 0, 1, k, 1, 1);
        expect_mark(l, 0, 0, "same regions on the other link type");
        expect_mark(l, 1, 0, "same regions on the other link type");
        if (t == 1) begin
          expect_mark(k, 3, 1, "second candidate in the first region");
          expect_mark(k, 2, 0, "other region on the same link");
        end
        // The pair in the opposite order
        set_cand(k, 0, 6, 50 + e);
        set_cand(k, 1, 2, 40 + e);
        directed_iso($sformatf("same-link type %0d entry %0d swapped", t, e), k, 0, 1, k, 1, 1);
        write_self_entry(t, e, 1'b0, 40 + e, 50 + e);
        directed_iso($sformatf("same-link type %0d entry %0d disabled", t, e), k, 0, 0, k, 1, 0);
      end
    end

    // ROI_1 EQUAL TO ROI_2
    // Two candidates of one link in that region mark each other. One alone
    // is not paired with itself.
    write_self_entry(1, ISO_SELF - 1, 1'b1, 77, 77);
    write_self_entry(0, 0, 1'b1, 77, 77);
    clear_cands();
    k = NUM_BARREL + 5;
    set_cand(k, 0, 4, 77);
    set_cand(k, 2, 7, 77);
    set_cand(k, 3, 7, 78);
    set_cand(NUM_BARREL + 6, 1, 9, 77);
    set_cand(NUM_BARREL + 6, 2, 9, 76);
    set_cand(3, 1, 5, 77);
    set_cand(3, 0, 0, 77);
    directed_iso("equal regions, endcap", k, 0, 1, k, 2, 1);
    expect_mark(k, 3, 0, "other region");
    expect_mark(NUM_BARREL + 6, 1, 0, "single candidate in the region");
    expect_mark(3, 1, 0, "partner with pt zero");
    set_cand(3, 0, 1, 77);
    directed_iso("equal regions, barrel", 3, 0, 1, 3, 1, 1);

    // ISO_PT_MIN
    // Partners at, above and below the minimum, on a boundary and on a link.
    // Zero counts every valid partner, like one.
    clear_cands();
    b = NUM_BARREL + NUM_ENDCAP + 3;
    bound_links(b, a, l);
    write_iso_entry(b, 0, 1'b1, 70, 71);
    set_cand(a, 1, 12, 70);
    set_cand(l, 3, 5, 71);
    set_cand(k, 0, 3, 77);
    set_cand(k, 2, 9, 77);
    set_pt_min(8);
    directed_iso("partner below ISO_PT_MIN", a, 1, 0, l, 3, 1);
    expect_mark(k, 0, 1, "same-link partner above ISO_PT_MIN");
    expect_mark(k, 2, 0, "same-link partner below ISO_PT_MIN");
    set_pt_min(5);
    directed_iso("partner at ISO_PT_MIN", a, 1, 1, l, 3, 1);
    expect_mark(k, 2, 0, "same-link partner below ISO_PT_MIN");
    set_pt_min(13);
    directed_iso("both partners below ISO_PT_MIN", a, 1, 0, l, 3, 0);
    set_pt_min(15);
    set_cand(a, 1, 15, 70);
    directed_iso("partner at ISO_PT_MIN 15", a, 1, 0, l, 3, 1);
    set_pt_min(1);
    set_cand(a, 1, 1, 70);
    directed_iso("ISO_PT_MIN 1", a, 1, 1, l, 3, 1);
    set_pt_min(0);
    directed_iso("ISO_PT_MIN 0", a, 1, 1, l, 3, 1);
    expect_mark(k, 2, 1, "same-link partner, ISO_PT_MIN 0");
    // A slot with pt zero in the partner region is no partner.
    set_cand(l, 3, 0, 71);
    set_cand(l, 2, 0, 71);
    directed_iso("partner with pt zero", a, 1, 0, k, 0, 1);

    // PARTNER NOT ADMITTED OR WITHOUT A GOOD FRAME
    // The partner's link is qualified when the keys are formed, with the
    // admission of the crossing and the frame_good registered at the end of
    // its cycle 0, so each case follows a crossing with the opposite value.
    set_cand(l, 3, 5, 71);
    set_cand(a, 1, 12, 70);
    set_pt_min(3);
    directed_iso("partner link good", a, 1, 1, l, 3, 1);
    directed_iso("partner frame bad", a, 1, 0, k, 2, 1, ~(NL'(1) << l));
    directed_iso("partner frame good again", a, 1, 1, l, 3, 1);
    directed_iso("other frame bad", l, 3, 0, k, 0, 1, ~(NL'(1) << a));
    xing_ok = ~(NL'(1) << l);
    directed_iso("partner link not admitted", a, 1, 0, k, 2, 1);
    xing_ok = ~(NL'(1) << a);
    directed_iso("other link not admitted", l, 3, 0, k, 2, 1);
    xing_ok = '1;
    directed_iso("both admitted again", a, 1, 1, l, 3, 1);

    // A VETOED PARTNER STILL COUNTS
    // The overlap entry vetoes the endcap candidate in region 71. It still
    // marks its isolation partner across the boundary, and its same-link
    // partner in region 72.
    write_entry(b, 1, 1'b1, 70, 71);
    write_self_entry(1, 0, 1'b1, 71, 72);
    set_cand(a, 1, 12, 70);
    set_cand(l, 3, 5, 71);
    set_cand(l, 0, 9, 72);
    directed("vetoed partner, veto", a, 1, 0, l, 3, 1);
    expect_mark(a, 1, 1, "vetoed partner across the boundary");
    expect_mark(l, 0, 1, "vetoed partner on the same link");
    expect_mark(l, 3, 1, "vetoed candidate");
    write_entry(b, 1, 1'b0, 0, 0);
    write_self_entry(1, 0, 1'b0, 0, 0);

    // TABLE WRITES IN EVERY CYCLE
    // An entry that is enabled and then disabled again by a write placed in
    // each cycle of a crossing, alternately in the boundary and the same-link
    // table. A write acts at the edge that ends its cycle and completes in
    // the next, so the crossing that writes never uses it and the next one
    // always does.
    write_iso_entry(b, 0, 1'b0, 70, 71);
    write_self_entry(1, ISO_SELF - 1, 1'b0, 77, 77);
    set_pt_min(0);
    /*verilator unroll_disable*/
    for (int c = 0; c < 11; c++) begin
      /*verilator unroll_disable*/
      for (int on = 1; on >= 0; on--) begin
        step_name = $sformatf("isolation write in cycle %0d, enable %0d", c, on);
        if (c % 2 == 0) crossing('1, c, b * ISO_PAIRS, {on[0], 8'd71, 8'd70}, 3'b111, 1'b1);
        else crossing('1, c, SELF_WORD + 2 * ISO_SELF - 1, {on[0], 8'd77, 8'd77}, 3'b111, 1'b1);
        expect_mark((c % 2 == 0) ? a : k, (c % 2 == 0) ? 1 : 0, !on[0], step_name);
        crossing('1);
        expect_mark((c % 2 == 0) ? a : k, (c % 2 == 0) ? 1 : 0, on[0], step_name);
      end
    end

    // ISO_PT_MIN IN EVERY CYCLE
    // A value that completes in cycle 0 is used by that crossing, and one
    // that completes in cycles 1 to 10 by the next.
    write_iso_entry(b, 0, 1'b1, 70, 71);
    set_pt_min(8);
    /*verilator unroll_disable*/
    for (int c = 0; c < 11; c++) begin
      step_name = $sformatf("ISO_PT_MIN in cycle %0d", c);
      crossing('1, -1, 0, '0, 3'b111, 1'b0, c, 4'd3);
      expect_mark(a, 1, c == 0, step_name);
      crossing('1, -1, 0, '0, 3'b111, 1'b0, c, 4'd8);
      expect_mark(a, 1, c != 0, step_name);
      crossing('1);
      expect_mark(a, 1, 0, step_name);
    end
    write_iso_entry(b, 0, 1'b0, 0, 0);

    // RANDOM CROSSINGS
    // Regions come from a small set so that pairs match often, and the
    // same-link entries use equal regions now and then.
    step_name = "random";
    for (int n = 0; n < NENTRY; n++) begin
      rbus_ovl_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = {1'($urandom_range(3) != 0), 8'($urandom_range(3)), 8'($urandom_range(3))};
      step();
    end
    for (int n = 0; n < NISO + NSELF; n++) begin
      rbus_iso_wr = 1'b1;
      rbus_ovl_addr = (n < NISO) ? n[9:0] : 10'(SELF_WORD + n - NISO);
      rbus_ovl_wdata = {1'($urandom_range(2) == 0), 8'($urandom_range(3)), 8'($urandom_range(3))};
      step();
    end
    for (int x = 0; x < RANDOM_XINGS; x++) begin
      foreach (cand_word[c]) begin
        cand_word[c] = {4'($urandom), 4'($urandom_range(15)), 8'($urandom_range(3))};
        if ($urandom_range(3) == 0) cand_word[c][11:8] = 4'd0;
        if ($urandom_range(7) == 0) cand_word[c][11:8] = 4'($urandom_range(2) + 5);
      end
      foreach (xing_ok[n]) xing_ok[n] = $urandom_range(15) != 0;
      foreach (xing_good[n]) xing_good[n] = $urandom_range(3) != 0;
      case ($urandom_range(2))
        0: s = $urandom_range(NENTRY - 1);
        1: s = $urandom_range(NISO + 3);
        default: s = SELF_WORD + $urandom_range(NSELF);
      endcase
      crossing(xing_good, $urandom_range(14), s,
               {1'($urandom), 8'($urandom_range(3)), 8'($urandom_range(3))},
               3'($urandom_range(1, 7)), s >= NENTRY || $urandom_range(1) == 0,
               ($urandom_range(2) == 0) ? $urandom_range(10) : -1,
               ($urandom_range(3) == 0) ? 4'($urandom) : 4'($urandom_range(6)));
    end

    // RESET IN MID-TRAFFIC
    // The tables return to zero, and the next write after the release is taken.
    #300;
    rst_n = 1'b0;
    foreach (table_now[n]) table_now[n] = '0;
    foreach (iso_now[n]) iso_now[n] = '0;
    foreach (self_now[n]) self_now[n] = '0;
    #1000;
    for (int n = 0; n < NENTRY; n += 5) check_read(n);
    for (int n = 0; n < NSELF; n++) check_read(SELF_WORD + n);
    tim_run = 1'b0;
    tim_phase = 4'd0;
    @(posedge clk);
    #200;
    rst_n = 1'b1;
    rbus_ovl_wr = 1'b1;
    rbus_ovl_addr = 10'd3;
    rbus_ovl_wdata = 17'h1abcd;
    apb_paddr = 3;
    step();
    #10;
    check_read_back();
    rbus_iso_wr = 1'b1;
    rbus_ovl_addr = 10'(SELF_WORD + 1);
    rbus_ovl_wdata = 17'h1a5a5;
    apb_paddr = 10'(SELF_WORD + 1);
    step();
    #10;
    check_read_back();
    tim_run = 1'b1;
    clear_cands();
    xing_ok = '1;
    set_pt_min(0);
    write_entry(1, 1, 1'b1, 2, 3);
    set_cand(1, 1, 7, 2);
    set_cand(2, 0, 9, 3);
    directed("after reset", 1, 1, 1, 2, 0, 0);
    write_iso_entry(1, 0, 1'b1, 2, 3);
    directed_iso("isolation after reset", 1, 1, 1, 2, 0, 1);

    if (vetoes_seen < RANDOM_XINGS) fail($sformatf("only %0d vetoes in the random part", vetoes_seen));
    if (marks_seen < RANDOM_XINGS || self_marks_seen < RANDOM_XINGS / 4 ||
        unmarked_seen < RANDOM_XINGS)
      fail($sformatf("only %0d marks, %0d of them same-link, and %0d unmarked", marks_seen,
                     self_marks_seen, unmarked_seen));
    $display("%s: %0d veto checks, %0d expected vetoes, %0d read-back checks", NAME, checks,
             vetoes_seen, reads_checked);
    $display("%s: %0d isolation checks, %0d expected marks (%0d same-link), %0d unmarked", NAME,
             iso_checks, marks_seen, self_marks_seen, unmarked_seen);
    $display("PASS: %s", NAME);
    $finish(0);
  end

endmodule
