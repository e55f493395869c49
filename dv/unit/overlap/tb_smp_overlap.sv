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
  localparam int NENTRY = NBOUND * PAIRS;
  localparam int ENTRY_AW = $clog2(NENTRY);
  localparam int HB = NUM_BARREL / 2;
  localparam int HE = NUM_ENDCAP / 2;
  localparam int NBS = NUM_BARREL / 4;  // barrel links per slice
  localparam int NES = NUM_ENDCAP / 4;
  localparam int RANDOM_XINGS = 400;
  localparam int MAX_CYCLES = 40000;
  localparam string NAME = (NUM_BARREL == 32) ? "overlap large" : "overlap small";

  logic clk;
  logic rst_n = 1'b0;
  logic [3:0] tim_phase = '0;
  logic tim_run = 1'b0;
  logic [32*NUM_BARREL-1:0] lnk_rd_cand_b = '0;
  logic [64*NUM_ENDCAP-1:0] lnk_rd_cand_e = '0;
  logic [NL-1:0] dec_admit_q = '0;
  logic [NL-1:0] lnk_frame_good = '0;
  wire [NCAND-1:0] ovl_veto;
  logic [ENTRY_AW+1:2] apb_paddr = '0;
  logic rbus_ovl_wr = 1'b0;
  logic [9:0] rbus_ovl_addr = '0;
  logic [16:0] rbus_ovl_wdata = '0;
  logic [2:0] rbus_ovl_wstrb = '1;
  wire [16:0] rbus_ovl_rdata;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  smp_overlap #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .OVL_PAIRS (PAIRS)
  ) u_dut (
      .clk_sys       (clk),
      .rst_sys_n     (rst_n),
      .tim_phase     (tim_phase),
      .tim_run       (tim_run),
      .lnk_rd_cand_b (lnk_rd_cand_b),
      .lnk_rd_cand_e (lnk_rd_cand_e),
      .dec_admit_q        (dec_admit_q),
      .lnk_frame_good(lnk_frame_good),
      .ovl_veto      (ovl_veto),
      .apb_paddr     (apb_paddr),
      .rbus_ovl_wr   (rbus_ovl_wr),
      .rbus_ovl_addr (rbus_ovl_addr),
      .rbus_ovl_wdata(rbus_ovl_wdata),
      .rbus_ovl_wstrb(rbus_ovl_wstrb),
      .rbus_ovl_rdata(rbus_ovl_rdata)
  );

  // MODEL STATE
  logic [16:0] table_now[NENTRY];  // after the writes seen so far
  logic [16:0] table_used[NENTRY];  // as seen in cycle 0 of this crossing
  logic [15:0] cand_word[NCAND];
  logic [NL-1:0] xing_ok;
  logic [NL-1:0] xing_good;
  bit expected[NCAND];
  int read_entry = 0;  // entry of the PADDR taken at the last edge
  int reads_checked = 0;
  int cycle = 0;
  int vetoes_seen = 0;
  int checks = 0;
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

  function automatic bit valid(int c);
    return (pt_of(c) != 0) && xing_ok[link_of(c)] && xing_good[link_of(c)];
  endfunction

  // REFERENCE
  function automatic void model_veto();
    int a, l, ca, cb;
    logic [16:0] entry;
    foreach (expected[c]) expected[c] = 1'b0;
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

  // CYCLE STEP
  // Inputs change 200 ps after an edge. Table writes are applied to the
  // model at the edge that samples them, only in the bits under the mask.
  // The mask returns to all bits after every cycle. The read-back shows the
  // entry of the PADDR taken at the last edge, and PADDR moves on after the
  // edge so that a select straight from the port is seen.
  task automatic step();
    logic wr;
    logic [9:0] addr;
    logic [16:0] data;
    logic [16:0] mask;
    wr = rbus_ovl_wr;
    addr = rbus_ovl_addr;
    data = rbus_ovl_wdata;
    mask = byte_mask(rbus_ovl_wstrb);
    read_entry = int'(apb_paddr);
    @(posedge clk);
    if (wr && rst_n && int'(addr) < NENTRY)
      table_now[int'(addr)] = (table_now[int'(addr)] & ~mask) | (data & mask);
    #200;
    rbus_ovl_wr = 1'b0;
    rbus_ovl_wstrb = '1;
    apb_paddr = ENTRY_AW'($urandom);
  endtask

  // A byte mask as the register file drives it from the APB strobes.
  function automatic logic [16:0] byte_mask(input logic [2:0] strb);
    return {strb[2], {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Entries beyond the table, up to the range of the entry bits, read zero.
  task automatic check_read_back();
    reads_checked++;
    if (read_entry < NENTRY) begin
      if (rbus_ovl_rdata !== table_now[read_entry]) begin
        fail($sformatf("read entry %0d gave %h, expected %h", read_entry, rbus_ovl_rdata,
                       table_now[read_entry]));
      end
    end else if (rbus_ovl_rdata !== '0) begin
      fail($sformatf("read beyond the table at %0d gave %h", read_entry, rbus_ovl_rdata));
    end
  endtask

  // PADDR of a setup phase in this cycle, read back after the next edge
  task automatic check_read(input int addr);
    apb_paddr = addr[ENTRY_AW-1:0];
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

  // One crossing. The candidate words and link status are presented at the
  // strobe edge, frame_good at the end of cycle 0. A table write can be
  // placed in any cycle. PADDR moves in every cycle, and the read-back is
  // checked in every cycle.
  task automatic crossing(input logic [NL-1:0] good, input int write_cycle = -1,
                          input int write_addr = 0, input logic [16:0] write_data = '0,
                          input logic [2:0] write_strb = 3'b111);
    step();
    tim_phase = 4'd0;
    for (int c = 0; c < NCAND; c++) begin
      if (c < 2 * NUM_BARREL) lnk_rd_cand_b[16*c+:16] = cand_word[c];
      else lnk_rd_cand_e[16*(c-2*NUM_BARREL)+:16] = cand_word[c];
    end
    dec_admit_q = xing_ok;
    table_used = table_now;
    for (int phase = 0; phase < 11; phase++) begin
      if (phase > 0) begin
        step();
        tim_phase = phase[3:0];
      end
      if (phase == 1) begin
        lnk_frame_good = good;
        xing_good = good;
        model_veto();
      end
      #10;
      if (phase >= 1 && phase <= 4) check_veto(phase);
      if (phase == 4) foreach (expected[c]) vetoes_seen += int'(expected[c] && valid(c));
      check_read_back();
      apb_paddr = ENTRY_AW'($urandom_range(NENTRY + 7));
      if (phase == write_cycle) begin
        rbus_ovl_wr = 1'b1;
        rbus_ovl_addr = write_addr[9:0];
        rbus_ovl_wdata = write_data;
        rbus_ovl_wstrb = write_strb;
        // Now and then the read-back of the entry under write
        if ($urandom_range(1) == 0) apb_paddr = write_addr[ENTRY_AW-1:0];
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

  task automatic expect_cand(input int link, input int slot, input bit vetoed, input string what);
    int c;
    c = first_cand(link) + slot;
    if (expected[c] != vetoed) fail($sformatf("%s: model disagrees on candidate %0d", what, c));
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

  /* verilator lint_on UNUSEDSIGNAL */

  // STIMULUS
  initial begin
    int a, l, b, s, bound_b, bound_e;
    void'($urandom(SEED));
    foreach (table_now[n]) table_now[n] = '0;
    clear_cands();
    xing_ok = '1;
    xing_good = '1;

    // RESET
    repeat (3) @(posedge clk);
    #200;
    for (int n = 0; n < NENTRY + 8; n += 7) check_read(n);
    rst_n = 1'b1;
    step();
    tim_run = 1'b1;

    // TABLE READ-BACK
    // Every entry gets a random value, and writes above the table are ignored.
    // The read-back decodes only the entry bits of PADDR.
    for (int n = 0; n < NENTRY; n++) begin
      rbus_ovl_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = 17'($urandom);
      step();
    end
    for (int n = NENTRY; n < 1024; n += 13) begin
      rbus_ovl_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = '1;
      step();
    end
    for (int n = 0; n < (1 << ENTRY_AW); n++) check_read(n);
    // Writes with byte strobes change only the bytes under them, each mask
    // on every entry in turn.
    for (int m = 0; m < 8; m++) begin
      for (int n = 0; n < NENTRY; n++) begin
        rbus_ovl_wr = 1'b1;
        rbus_ovl_addr = n[9:0];
        rbus_ovl_wdata = 17'($urandom);
        rbus_ovl_wstrb = 3'(m);
        step();
      end
      for (int n = 0; n < NENTRY; n++) check_read(n);
    end
    clear_table();
    for (int n = 0; n < NENTRY; n++) check_read(n);

    // EVERY ENTRY OF A BOUNDARY
    // One boundary of each kind, each entry alone, with the other entry
    // holding the same regions but disabled.
    for (int kind = 0; kind < 3; kind++) begin
      b = (kind == 0) ? HB - 1 : (kind == 1) ? NUM_BARREL + NUM_ENDCAP - 1 :
          NUM_BARREL + NUM_ENDCAP + HE + 1;
      bound_links(b, a, l);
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

    // RANDOM CROSSINGS
    // Regions come from a small set so that pairs match often.
    for (int n = 0; n < NENTRY; n++) begin
      rbus_ovl_wr = 1'b1;
      rbus_ovl_addr = n[9:0];
      rbus_ovl_wdata = {1'($urandom_range(3) != 0), 8'($urandom_range(3)), 8'($urandom_range(3))};
      step();
    end
    for (int x = 0; x < RANDOM_XINGS; x++) begin
      foreach (cand_word[c]) begin
        cand_word[c] = {4'($urandom), 4'($urandom_range(15)), 8'($urandom_range(3))};
        if ($urandom_range(3) == 0) cand_word[c][11:8] = 4'd0;
        if ($urandom_range(7) == 0) cand_word[c][11:8] = 4'($urandom_range(2) + 5);
      end
      foreach (xing_ok[k]) xing_ok[k] = $urandom_range(15) != 0;
      s = $urandom_range(NENTRY - 1);
      foreach (xing_good[k]) xing_good[k] = $urandom_range(3) != 0;
      crossing(xing_good, $urandom_range(14), s,
               {1'($urandom), 8'($urandom_range(3)), 8'($urandom_range(3))},
               3'($urandom_range(1, 7)));
    end

    // RESET IN MID-TRAFFIC
    // The table returns to zero, and the next write after the release is taken.
    #300;
    rst_n = 1'b0;
    foreach (table_now[n]) table_now[n] = '0;
    #1000;
    for (int n = 0; n < NENTRY; n += 5) check_read(n);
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
    tim_run = 1'b1;
    clear_cands();
    xing_ok = '1;
    write_entry(1, 1, 1'b1, 2, 3);
    set_cand(1, 1, 7, 2);
    set_cand(2, 0, 9, 3);
    directed("after reset", 1, 1, 1, 2, 0, 0);

    if (vetoes_seen < RANDOM_XINGS) fail($sformatf("only %0d vetoes in the random part", vetoes_seen));
    $display("%s: %0d candidate checks, %0d expected vetoes, %0d read-back checks", NAME, checks,
             vetoes_seen, reads_checked);
    $display("PASS: %s", NAME);
    $finish(0);
  end

endmodule
