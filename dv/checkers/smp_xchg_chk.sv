// Assertions on the candidate exchange: launch edges, held results, enables and the use of good words only.
// The properties are disabled by the reset, which Verilator takes as a
// synchronous use of it.
/* verilator lint_off SYNCASYNCNET */
module smp_xchg_chk (
    input logic        clk_sys,
    input logic        rst_sys_n,
    input logic        tim_run,
    input logic [ 3:0] tim_phase,
    input logic [11:0] tim_bc,
    input logic [11:0] cfg_trig_age,
    input logic [11:0] cfg_orbit_len,
    input logic [ 1:0] cfg_xch_en,
    input logic [ 1:0] spy_play_edge,
    input logic [62:0] xl_tx_data,
    input logic [62:0] xu_tx_data,
    input logic [62:0] xl_rx_data,
    input logic [62:0] xu_rx_data,
    input logic [23:0] xch_veto,
    input logic [23:0] xch_not_iso,
    input logic [ 1:0] xch_used,
    input logic [ 1:0] xch_played,
    input logic [ 1:0] xch_bad
);

  // Every property is one expression over the checker's own registers and
  // the ports, so the exchange proof takes this checker as it is.

  localparam int A_W = 55;  // group A
  localparam int W = 63;
  localparam int NCAND = 12;  // edge candidates per end
  localparam int BCID_LSB = 40;
  localparam int MARK = 52;
  localparam int END = 53;
  localparam int PLAYED = 54;

  function automatic logic [7:0] crc8(input logic [A_W-1:0] data);
    logic [55:0] bytes;
    logic [ 7:0] crc;
    bytes = 56'(data);
    crc   = 8'h00;
    for (int b = 0; b < 7; b++) begin
      for (int i = 7; i >= 0; i--) begin
        crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ bytes[8*b+i]) ? 8'h07 : 8'h00);
      end
    end
    return crc;
  endfunction

  // CROSSING SCHEDULE
  wire cycle0 = tim_run && tim_phase == 4'd0;
  wire cycle1 = tim_run && tim_phase == 4'd1;
  wire cycle2 = tim_run && tim_phase == 4'd2;
  wire cycle3 = tim_run && tim_phase == 4'd3;

  logic edge1_q;  // the last edge launched group A
  logic edge2_q;
  logic edge4_q;  // the last edge registered the results
  logic seen_q;  // a crossing has started since reset
  logic first_q;  // the current crossing is the first after reset
  logic [1:0] en_a_q;  // XCH_EN of cycle 0, from edge 1
  logic [1:0] en_b_q;  // the same from edge 2
  logic [1:0] play_a_q;  // played edge links of cycle 0, from edge 1
  logic [11:0] bcid_q;  // frame BCID of the crossing

  wire [12:0] age_diff = {1'b0, tim_bc} - {1'b0, cfg_trig_age};
  wire [11:0] bcid = age_diff[12] ? age_diff[11:0] + cfg_orbit_len : age_diff[11:0];

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      edge1_q <= 1'b0;
      edge2_q <= 1'b0;
      edge4_q <= 1'b0;
      seen_q  <= 1'b0;
      first_q <= 1'b0;
      en_a_q  <= 2'b00;
      en_b_q  <= 2'b00;
      play_a_q <= 2'b00;
      bcid_q  <= 12'd0;
    end else begin
      edge1_q <= cycle0;
      edge2_q <= cycle1;
      edge4_q <= cycle3;
      if (cycle0) begin
        seen_q  <= 1'b1;
        first_q <= !seen_q;
        en_a_q  <= cfg_xch_en;
        play_a_q <= spy_play_edge;
        bcid_q  <= bcid;
      end
      if (cycle1) en_b_q <= en_a_q;
    end
  end

  // HELD RESULTS
  logic [23:0] veto_q;
  logic [23:0] not_iso_q;
  logic [ 1:0] used_q;
  logic [ 1:0] played_q;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      veto_q <= '0;
      not_iso_q <= '0;
      used_q <= '0;
      played_q <= '0;
    end else begin
      veto_q <= xch_veto;
      not_iso_q <= xch_not_iso;
      used_q <= xch_used;
      played_q <= xch_played;
    end
  end

  a_results_held :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                   edge4_q || (xch_veto == veto_q && xch_not_iso == not_iso_q && xch_used == used_q &&
                               xch_played == played_q));

  // ENDS
  // The received word is judged at edge 4 from the capture of edge 3 and
  // the word at the port then, which is what the capture of edge 4 holds.
  // Captures are data and are not reset, as in the unit.
  wire [2*W-1:0] tx_words = {xu_tx_data, xl_tx_data};
  wire [2*W-1:0] rx_words = {xu_rx_data, xl_rx_data};

  for (genvar x = 0; x < 2; x++) begin : g_end
    logic [W-1:0] tx_prev_q;
    logic [A_W-1:0] cap3_q;
    logic good_q;  // word good in the crossing whose results are out
    logic rx_played_q;  // PLAYED of that word
    logic bad_q;

    wire [W-1:0] tx = tx_words[W*x+:W];
    wire [A_W-1:0] rx_a = rx_words[W*x+:A_W];
    wire [7:0] rx_b = rx_words[W*x+A_W+:8];
    wire good = en_a_q[x] && !first_q && rx_a[MARK] && rx_a[END] == (x == 0) &&
        rx_a[BCID_LSB+:12] == bcid_q && rx_a == cap3_q && rx_b == crc8(
        rx_a
    );

    always_ff @(posedge clk_sys) begin
      if (cycle2) cap3_q <= rx_a;
    end

    always_ff @(posedge clk_sys or negedge rst_sys_n) begin
      if (!rst_sys_n) begin
        tx_prev_q <= '0;
        good_q <= 1'b0;
        rx_played_q <= 1'b0;
        bad_q <= 1'b0;
      end else begin
        tx_prev_q <= tx;
        if (cycle3) begin
          good_q <= good;
          rx_played_q <= rx_a[PLAYED];
        end
        bad_q <= cycle3 && en_a_q[x] && !first_q && !good;
      end
    end

    // LAUNCH EDGES
    a_group_a_edge :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     edge1_q || tx[A_W-1:0] == tx_prev_q[A_W-1:0]);

    a_played_edge :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     edge1_q || tx[PLAYED] == tx_prev_q[PLAYED]);

    a_group_b_edge :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     edge2_q || tx[W-1:A_W] == tx_prev_q[W-1:A_W]);

    // WORD SENT
    a_off_group_a :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) en_a_q[x] || tx[A_W-1:0] == '0);

    a_off_group_b :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) en_b_q[x] || tx[W-1:A_W] == '0);

    a_sent_head :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     !en_a_q[x] || (tx[MARK] && tx[END] == (x == 1) && tx[BCID_LSB+:12] == bcid_q));

    a_sent_played :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     tx[PLAYED] == (en_a_q[x] && play_a_q[x]));

    a_sent_crc :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) cycle1 || tx[W-1:A_W] == crc8(
        tx[A_W-1:0]
    ));

    // WORD RECEIVED
    a_bad_unused :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     good_q || (xch_veto[NCAND*x+:NCAND] == '0 && xch_not_iso[NCAND*x+:NCAND] == '0));

    a_used :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) xch_used[x] == good_q);

    a_played :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
                     xch_played[x] == (good_q && rx_played_q));

    a_bad_pulse :
    assert property (@(posedge clk_sys) disable iff (!rst_sys_n) xch_bad[x] == bad_q);
  end

endmodule
