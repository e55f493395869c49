// Pipelined compare-exchange network of the sorter, descending, pruned to its outputs.
module smp_sort_net #(
    parameter integer MERGE = 0,  // 0 sorts KEYS_IN keys, 1 merges two sorted lists of NOUT
    parameter integer TABLES = 1,  // 1 thesis tables, 0 Batcher merge exchange
    parameter integer LINES = 22,
    parameter integer KEYS_IN = 22,  // driven input lines, the others are empty
    parameter integer NOUT = 16,
    parameter integer LEVELS = 12,
    parameter integer FIRST = 0,  // levels before this network on the path
    parameter integer OUT_REG = 1,  // register the output when its level is due
    parameter integer REC_W = 25,
    parameter integer KEY_W = 13
) (
    input clk_sys,
    input [KEYS_IN*REC_W-1:0] srt_in_rec,
    output [NOUT*REC_W-1:0] srt_out_rec
);

  localparam integer SNET_LINES = 22;
  localparam integer SNET_LEVELS = 12;
  localparam integer SNET_PAIRS = 11;
  localparam integer MNET_LEVELS = 5;
  localparam integer MNET_PAIRS = 16;

  // S-NETWORK, BADDAR 22 KEYS TO 16
  // Thesis "Low-latency high-bandwidth circuit and system design for trigger
  // systems in high energy physics", Table 7.4. Pair k of a stage is
  // {line a, line b}, 1-based, a keeps the higher key. Zero marks no pair.
  // verilog_format: off
  function [SNET_PAIRS*10-1:0] snet_stage;
    input integer stage;
    reg [SNET_PAIRS*10-1:0] row;
    begin
      case (stage)
        1: row = {5'd1, 5'd2, 5'd3, 5'd4, 5'd5, 5'd6, 5'd7, 5'd8,
                  5'd9, 5'd10, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15, 5'd16,
                  5'd17, 5'd18, 5'd19, 5'd20, 5'd21, 5'd22};
        2: row = {5'd1, 5'd3, 5'd2, 5'd4, 5'd5, 5'd7, 5'd6, 5'd8,
                  5'd9, 5'd11, 5'd10, 5'd12, 5'd13, 5'd15, 5'd14, 5'd16,
                  5'd17, 5'd22, 5'd18, 5'd20, 5'd19, 5'd21};
        3: row = {5'd1, 5'd5, 5'd2, 5'd6, 5'd3, 5'd7, 5'd4, 5'd8,
                  5'd9, 5'd13, 5'd10, 5'd14, 5'd11, 5'd15, 5'd12, 5'd16,
                  5'd17, 5'd19, 5'd18, 5'd21, 5'd20, 5'd22};
        4: row = {5'd1, 5'd9, 5'd2, 5'd17, 5'd3, 5'd11, 5'd4, 5'd21,
                  5'd5, 5'd13, 5'd6, 5'd14, 5'd7, 5'd15, 5'd8, 5'd16,
                  5'd10, 5'd19, 5'd12, 5'd22, 5'd18, 5'd20};
        5: row = {5'd2, 5'd5, 5'd3, 5'd10, 5'd4, 5'd13, 5'd6, 5'd18,
                  5'd7, 5'd19, 5'd8, 5'd9, 5'd11, 5'd20, 5'd12, 5'd17,
                  5'd14, 5'd21, 5'd15, 5'd22, {2{5'd0}}};
        6: row = {5'd1, 5'd2, 5'd4, 5'd10, 5'd5, 5'd11, 5'd6, 5'd8,
                  5'd7, 5'd12, 5'd9, 5'd20, 5'd13, 5'd17, 5'd14, 5'd19,
                  5'd15, 5'd18, 5'd16, 5'd22, {2{5'd0}}};
        7: row = {5'd2, 5'd6, 5'd3, 5'd4, 5'd5, 5'd7, 5'd8, 5'd10,
                  5'd9, 5'd14, 5'd11, 5'd12, 5'd13, 5'd15, 5'd16, 5'd20,
                  5'd17, 5'd18, 5'd19, 5'd21, {2{5'd0}}};
        8: row = {5'd2, 5'd3, 5'd4, 5'd7, 5'd5, 5'd6, 5'd8, 5'd11,
                  5'd9, 5'd13, 5'd10, 5'd12, 5'd14, 5'd15, 5'd16, 5'd18,
                  5'd17, 5'd19, 5'd20, 5'd21, {2{5'd0}}};
        9: row = {5'd3, 5'd4, 5'd6, 5'd8, 5'd7, 5'd9, 5'd10, 5'd11,
                  5'd12, 5'd17, 5'd13, 5'd14, 5'd15, 5'd16, 5'd19, 5'd20,
                  {6{5'd0}}};
        10: row = {5'd3, 5'd5, 5'd4, 5'd6, 5'd7, 5'd8, 5'd9, 5'd10,
                   5'd11, 5'd13, 5'd12, 5'd14, 5'd15, 5'd17, 5'd16, 5'd19,
                   {6{5'd0}}};
        11: row = {5'd4, 5'd5, 5'd6, 5'd7, 5'd8, 5'd9, 5'd10, 5'd11,
                   5'd12, 5'd13, 5'd14, 5'd15, 5'd16, 5'd17, {8{5'd0}}};
        12: row = {5'd5, 5'd6, 5'd7, 5'd8, 5'd9, 5'd10, 5'd11, 5'd12,
                   5'd13, 5'd14, 5'd15, 5'd16, {10{5'd0}}};
        default: row = {SNET_PAIRS * 10{1'b0}};
      endcase
      snet_stage = row;
    end
  endfunction
  // verilog_format: on

  function [9:0] snet_pair;
    input [SNET_PAIRS*10-1:0] row;
    input integer k;
    snet_pair = row[(SNET_PAIRS-1-k)*10+:10];
  endfunction

  // M-NETWORK, ODD-EVEN MERGE 16+16 TO 16
  // Same thesis, Table 7.5. Lines 1 to 16 take one sorted list, 17 to 32 the other.
  // verilog_format: off
  function [MNET_PAIRS*12-1:0] mnet_stage;
    input integer stage;
    reg [MNET_PAIRS*12-1:0] row;
    begin
      case (stage)
        1: row = {6'd1, 6'd17, 6'd2, 6'd18, 6'd3, 6'd19, 6'd4, 6'd20,
                  6'd5, 6'd21, 6'd6, 6'd22, 6'd7, 6'd23, 6'd8, 6'd24,
                  6'd9, 6'd25, 6'd10, 6'd26, 6'd11, 6'd27, 6'd12, 6'd28,
                  6'd13, 6'd29, 6'd14, 6'd30, 6'd15, 6'd31, 6'd16, 6'd32};
        2: row = {6'd9, 6'd17, 6'd10, 6'd18, 6'd11, 6'd19, 6'd12, 6'd20,
                  6'd13, 6'd21, 6'd14, 6'd22, 6'd15, 6'd23, 6'd16, 6'd24,
                  {16{6'd0}}};
        3: row = {6'd5, 6'd9, 6'd6, 6'd10, 6'd7, 6'd11, 6'd8, 6'd12,
                  6'd13, 6'd17, 6'd14, 6'd18, 6'd15, 6'd19, 6'd16, 6'd20,
                  {16{6'd0}}};
        4: row = {6'd3, 6'd5, 6'd4, 6'd6, 6'd7, 6'd9, 6'd8, 6'd10,
                  6'd11, 6'd13, 6'd12, 6'd14, 6'd15, 6'd17, 6'd16, 6'd18,
                  {16{6'd0}}};
        5: row = {6'd2, 6'd3, 6'd4, 6'd5, 6'd6, 6'd7, 6'd8, 6'd9,
                  6'd10, 6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17,
                  {16{6'd0}}};
        default: row = {MNET_PAIRS * 12{1'b0}};
      endcase
      mnet_stage = row;
    end
  endfunction
  // verilog_format: on

  function [11:0] mnet_pair;
    input [MNET_PAIRS*12-1:0] row;
    input integer k;
    mnet_pair = row[(MNET_PAIRS-1-k)*12+:12];
  endfunction

  // PARTNER LINES, 0-BASED, -1 FOR NONE
  function integer snet_partner;
    input integer stage;
    input integer at_line;
    integer k;
    integer a;
    integer b;
    reg [SNET_PAIRS*10-1:0] row;
    reg [9:0] pair;
    begin
      snet_partner = -1;
      row = snet_stage(stage);
      for (k = 0; k < SNET_PAIRS; k = k + 1) begin
        pair = snet_pair(row, k);
        a = {27'd0, pair[9:5]};
        b = {27'd0, pair[4:0]};
        if (a == at_line + 1) snet_partner = b - 1;
        if (b == at_line + 1) snet_partner = a - 1;
      end
    end
  endfunction

  // Table 7.5 for 16+16, the same odd-even merge by formula for other sizes
  function integer mnet_partner;
    input integer stage;
    input integer at_line;
    integer k;
    integer a;
    integer b;
    integer step;
    reg [MNET_PAIRS*12-1:0] row;
    reg [11:0] pair;
    begin
      mnet_partner = -1;
      if (TABLES != 0 && NOUT == MNET_PAIRS) begin
        row = mnet_stage(stage);
        for (k = 0; k < MNET_PAIRS; k = k + 1) begin
          pair = mnet_pair(row, k);
          a = {26'd0, pair[11:6]};
          b = {26'd0, pair[5:0]};
          if (a == at_line + 1) mnet_partner = b - 1;
          if (b == at_line + 1) mnet_partner = a - 1;
        end
      end else if (stage == 1) begin
        if (at_line < NOUT) mnet_partner = at_line + NOUT;
        else if (at_line < 2 * NOUT) mnet_partner = at_line - NOUT;
      end else begin
        step = NOUT >> (stage - 1);
        if ((at_line & step) != 0 && at_line + step < 2 * NOUT) mnet_partner = at_line + step;
        else if (at_line >= step && at_line < 2 * NOUT && ((at_line - step) & step) != 0)
          mnet_partner = at_line - step;
      end
    end
  endfunction

  // Four S-networks on blocks of 22 lines, then merges of block pairs
  function integer slice_partner;
    input integer at_level;
    input integer at_line;
    integer base;
    integer span;
    integer stage;
    integer offset;
    integer pos;
    integer other;
    begin
      slice_partner = -1;
      if (at_level <= SNET_LEVELS) begin
        base  = (at_line / SNET_LINES) * SNET_LINES;
        other = snet_partner(at_level, at_line - base);
        if (other >= 0) slice_partner = base + other;
      end else begin
        span = SNET_LINES << ((at_level - SNET_LEVELS - 1) / MNET_LEVELS);
        stage = (at_level - SNET_LEVELS - 1) % MNET_LEVELS + 1;
        base = (at_line / (2 * span)) * 2 * span;
        offset = at_line - base;
        pos = -1;
        if (offset < NOUT) pos = offset;
        else if (offset >= span && offset < span + NOUT) pos = offset - span + NOUT;
        if (pos >= 0) begin
          other = mnet_partner(stage, pos);
          if (other >= 0 && other < NOUT) slice_partner = base + other;
          else if (other >= NOUT) slice_partner = base + span + other - NOUT;
        end
      end
    end
  endfunction

  // Knuth's Algorithm M for any line count, levels counted from 1
  function integer mx_partner;
    input integer at_level;
    input integer at_line;
    integer count;
    integer top;
    integer p;
    integer q;
    integer r;
    integer d;
    integer p_at;
    integer r_at;
    integer d_at;
    begin
      count = 0;
      top   = 1;
      while (top < LINES) top = top * 2;
      p_at = 0;
      r_at = 0;
      d_at = 0;
      for (p = top / 2; p > 0; p = p / 2) begin
        q = top / 2;
        r = 0;
        d = p;
        while (q >= p) begin
          count = count + 1;
          if (count == at_level) begin
            p_at = p;
            r_at = r;
            d_at = d;
          end
          if (q == p) q = 0;
          else begin
            d = q - p;
            q = q / 2;
            r = p;
          end
        end
      end
      mx_partner = -1;
      if (d_at > 0) begin
        if ((at_line & p_at) == r_at && at_line + d_at < LINES) mx_partner = at_line + d_at;
        else if (at_line >= d_at && ((at_line - d_at) & p_at) == r_at) mx_partner = at_line - d_at;
      end
    end
  endfunction

  function integer partner;
    input integer at_level;
    input integer at_line;
    begin
      if (MERGE != 0) partner = mnet_partner(at_level, at_line);
      else if (TABLES != 0) partner = slice_partner(at_level, at_line);
      else partner = mx_partner(at_level, at_line);
    end
  endfunction

  // LINE MASKS
  // Lines that hold the empty record after each level, whatever the inputs
  function [(LEVELS+1)*LINES-1:0] empty_table;
    input integer keys;
    integer lv;
    integer x;
    integer p;
    reg [LINES-1:0] empty;
    reg [LINES-1:0] next;
    begin
      for (x = 0; x < LINES; x = x + 1) empty[x] = (x >= keys);
      empty_table[0+:LINES] = empty;
      for (lv = 1; lv <= LEVELS; lv = lv + 1) begin
        next = empty;
        for (x = 0; x < LINES; x = x + 1) begin
          p = partner(lv, x);
          if (p > x) begin
            next[x] = empty[x] & empty[p];
            next[p] = empty[x] | empty[p];
          end
        end
        empty = next;
        empty_table[lv*LINES+:LINES] = empty;
      end
    end
  endfunction

  // Lines read by a later level or by the output, after each level
  function [(LEVELS+1)*LINES-1:0] live_table;
    input integer outputs;
    integer lv;
    integer x;
    integer p;
    reg [LINES-1:0] live;
    reg [LINES-1:0] next;
    begin
      for (x = 0; x < LINES; x = x + 1) live[x] = (x < outputs);
      live_table[LEVELS*LINES+:LINES] = live;
      for (lv = LEVELS; lv > 0; lv = lv - 1) begin
        next = live;
        for (x = 0; x < LINES; x = x + 1) begin
          p = partner(lv, x);
          if (p >= 0) next[x] = live[x] | live[p];
        end
        live = next;
        live_table[(lv-1)*LINES+:LINES] = live;
      end
    end
  endfunction

  localparam [(LEVELS+1)*LINES-1:0] EMPTY_ALL = empty_table(KEYS_IN);
  localparam [(LEVELS+1)*LINES-1:0] LIVE_ALL = live_table(NOUT);

  // NETWORK
  genvar level;
  genvar line;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam [LINES-1:0] EMPTY = EMPTY_ALL[level*LINES+:LINES];
      localparam [LINES-1:0] LIVE = LIVE_ALL[level*LINES+:LINES];
      localparam integer REG = ((level > 0) && ((FIRST + level) % 2 == 0) &&
          (level < LEVELS || OUT_REG != 0)) ? 1 : 0;

      // Lines that are empty or never read again are tied to zero and left
      // unread.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LINES*REC_W-1:0] srt_lvl_rec;
      /* verilator lint_on UNUSEDSIGNAL */

      if (level == 0) begin : g_input
        for (line = 0; line < LINES; line = line + 1) begin : g_line
          if (line < KEYS_IN && LIVE[line]) begin : g_key
            assign srt_lvl_rec[line*REC_W+:REC_W] = srt_in_rec[line*REC_W+:REC_W];
          end else begin : g_tie
            assign srt_lvl_rec[line*REC_W+:REC_W] = {REC_W{1'b0}};
          end
        end
      end else begin : g_cx
        localparam [LINES-1:0] EMPTY_IN = EMPTY_ALL[(level-1)*LINES+:LINES];
        wire [LINES-1:0] srt_swap;

        for (line = 0; line < LINES; line = line + 1) begin : g_line
          localparam integer OTHER = partner(level, line);
          localparam integer OTHER_SEL = (OTHER >= 0) ? OTHER : line;

          // One comparator per pair, at its upper line. The compare is
          // strict, so equal keys (two empty records) stay in place.
          if (OTHER > line && !EMPTY_IN[line] && !EMPTY_IN[OTHER] && (LIVE[line] || LIVE[OTHER]))
          begin : g_cmp
            assign srt_swap[line] = g_level[level-1].srt_lvl_rec[OTHER*REC_W+REC_W-1-:KEY_W] >
                g_level[level-1].srt_lvl_rec[line*REC_W+REC_W-1-:KEY_W];
          end else begin : g_no_cmp
            assign srt_swap[line] = 1'b0;
          end

          if (!LIVE[line] || EMPTY[line]) begin : g_tie
            assign srt_lvl_rec[line*REC_W+:REC_W] = {REC_W{1'b0}};
          end else begin : g_live
            wire [REC_W-1:0] srt_own_rec = g_level[level-1].srt_lvl_rec[line*REC_W+:REC_W];
            wire [REC_W-1:0] srt_other_rec = g_level[level-1].srt_lvl_rec[OTHER_SEL*REC_W+:REC_W];
            wire             srt_take_other;
            wire [REC_W-1:0] srt_cx_rec = srt_take_other ? srt_other_rec : srt_own_rec;

            if (OTHER < 0 || EMPTY_IN[OTHER]) begin : g_pass
              assign srt_take_other = 1'b0;
            end else if (EMPTY_IN[line]) begin : g_move
              assign srt_take_other = 1'b1;
            end else if (OTHER > line) begin : g_upper
              assign srt_take_other = srt_swap[line];
            end else begin : g_lower
              assign srt_take_other = srt_swap[OTHER];
            end

            // Pipeline register every second level of the whole path
            if (REG != 0) begin : g_flop
              reg [REC_W-1:0] srt_lvl_rec_q;
              always @(posedge clk_sys) srt_lvl_rec_q <= srt_cx_rec;
              assign srt_lvl_rec[line*REC_W+:REC_W] = srt_lvl_rec_q;
            end else begin : g_comb
              assign srt_lvl_rec[line*REC_W+:REC_W] = srt_cx_rec;
            end
          end
        end
      end
    end
  endgenerate

  assign srt_out_rec = g_level[LEVELS].srt_lvl_rec[NOUT*REC_W-1:0];

endmodule
