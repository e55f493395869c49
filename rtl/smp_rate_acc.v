// Rate counter increments of each crossing and the two accumulator sets they collect in.
module smp_rate_acc #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    clk_sys,
    rst_sys_n,
    tim_run,
    tim_phase,
    rate_count_q,
    rate_set_q,
    rate_link_q,
    rate_acc_clear,
    dec_slice_rec_q,
    dec_slice_rem_q,
    mlt_count_q,
    xch_used,
    rate_take,
    rate_take_set,
    rate_take_word,
    acc_take_q
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_slice_map.vh"
  `include "smp_regmap.vh"
  `include "smp_rate.vh"

  localparam integer KPS = SMP_KPS;
  localparam integer REC_W = SMP_REC_W;
  localparam integer NCNT = SMP_RATE_NCNT;
  localparam integer WORD_W = SMP_RATE_WORD_W;
  localparam integer BARREL_KEYS = SMP_CAND_BARREL * SMP_NB_SLICE;
  localparam integer TREE = (KPS > 64) ? 128 : (KPS > 32) ? 64 : 32;  // leaves of the count trees
  localparam integer SLICE_CNT_W = (KPS > 63) ? 7 : 6;
  localparam integer ACC_MAX_W = SMP_RATE_ACC_MAX_W;
  localparam integer LANE_W = SMP_RATE_LANES * ACC_MAX_W;

  input clk_sys;
  input rst_sys_n;
  input tim_run;
  input [3:0] tim_phase;
  input rate_count_q;  // the crossing of cycles 1 to 10 is counted
  input rate_set_q;  // accumulator set of that crossing
  input [6:0] rate_link_q;  // link of the PT counters
  input rate_acc_clear;
  input [KPS*REC_W-1:0] dec_slice_rec_q;
  input [KPS-1:0] dec_slice_rem_q;
  input [SMP_MULT_VEC_W-1:0] mlt_count_q;
  input [SMP_XCH_ENDS-1:0] xch_used;
  input rate_take;
  input rate_take_set;
  input [WORD_W-1:0] rate_take_word;
  output reg [LANE_W-1:0] acc_take_q;  // lanes of the word taken in the previous cycle

  // Largest increment of counter i in one crossing
  function integer max_increment;
    input integer index;
    begin
      if (index < SMP_RATE_IX_REMOVED) max_increment = (index < NUM_BARREL) ? 2 : 4;
      else if (index < SMP_RATE_IX_MULT1) max_increment = (index - SMP_NL < NUM_BARREL) ? 2 : 4;
      else if ((index >= SMP_RATE_IX_PT) && (index < SMP_RATE_IX_XINGS)) max_increment = 4;
      else if (index == SMP_RATE_IX_NOT_ISO) max_increment = SMP_NCAND;
      else max_increment = 1;
    end
  endfunction

  function integer acc_width;
    input integer index;
    begin
      acc_width = rate_bits(max_increment(index) * SMP_RATE_HOLD_XINGS);
    end
  endfunction

  // Slice and first key position of a link
  function integer link_slice;
    input integer link;
    integer q;
    begin
      link_slice = 0;
      if (link < NUM_BARREL) begin
        for (q = 0; q < NUM_BARREL; q = q + 1)
        if (slice_link(0, NUM_BARREL, q) == link) link_slice = q / SMP_NB_SLICE;
      end else begin
        for (q = 0; q < NUM_ENDCAP; q = q + 1)
        if (slice_link(NUM_BARREL, NUM_ENDCAP, q) == link) link_slice = q / SMP_NE_SLICE;
      end
    end
  endfunction

  function integer link_first_pos;
    input integer link;
    integer q;
    begin
      link_first_pos = 0;
      if (link < NUM_BARREL) begin
        for (q = 0; q < NUM_BARREL; q = q + 1)
        if (slice_link(0, NUM_BARREL, q) == link)
          link_first_pos = SMP_CAND_BARREL * (q % SMP_NB_SLICE);
      end else begin
        for (q = 0; q < NUM_ENDCAP; q = q + 1)
        if (slice_link(NUM_BARREL, NUM_ENDCAP, q) == link)
          link_first_pos = BARREL_KEYS + SMP_CAND_ENDCAP * (q % SMP_NE_SLICE);
      end
    end
  endfunction

  // Link of key position pos in slice k
  function integer pos_link;
    input integer position;
    input integer slice;
    begin
      if (position < BARREL_KEYS)
        pos_link = slice_link(0, NUM_BARREL, slice * SMP_NB_SLICE + position / SMP_CAND_BARREL);
      else
        pos_link = slice_link(
            NUM_BARREL,
            NUM_ENDCAP,
            slice * SMP_NE_SLICE + (position - BARREL_KEYS) / SMP_CAND_ENDCAP
        );
    end
  endfunction

  function integer pos_slot;
    input integer position;
    begin
      pos_slot = (position < BARREL_KEYS) ? position % SMP_CAND_BARREL :
          (position - BARREL_KEYS) % SMP_CAND_ENDCAP;
    end
  endfunction

  // STEPS
  // step_q[k] is high in cycle SLICE_START + 1 + k, when slice k is presented
  // (k < 4), and step_q[4] in the cycle after the last slice. late_q follows
  // step_q by one cycle for the counts that are registered first.
  reg [4:0] step_q;
  reg [3:0] late_q;
  genvar k;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      step_q <= 5'd0;
      late_q <= 4'd0;
    end else begin
      late_q <= step_q[3:0];
      step_q <= 5'd0;
      if (tim_run) begin
        if (tim_phase == SMP_SLICE_START[3:0]) step_q[0] <= 1'b1;
        if (tim_phase == SMP_SLICE_START[3:0] + 4'd1) step_q[1] <= 1'b1;
        if (tim_phase == SMP_SLICE_START[3:0] + 4'd2) step_q[2] <= 1'b1;
        if (tim_phase == SMP_SLICE_START[3:0] + 4'd3) step_q[3] <= 1'b1;
        if (tim_phase == SMP_SLICE_START[3:0] + 4'd4) step_q[4] <= 1'b1;
      end
    end
  end

  wire acc_late_on = rate_count_q && (|late_q);
  wire acc_last_on = rate_count_q && step_q[4];

  // KEY BITS
  wire [KPS-1:0] acc_used;
  wire [KPS-1:0] acc_not_iso;
  wire [4*KPS-1:0] acc_pt;
  genvar pos;

  generate
    for (pos = 0; pos < KPS; pos = pos + 1) begin : g_key
      assign acc_pt[4*pos+:4] = dec_slice_rec_q[REC_W*pos+SMP_REC_PT_LSB+:SMP_PT_W];
      assign acc_used[pos] = |acc_pt[4*pos+:4];
      assign acc_not_iso[pos] = dec_slice_rec_q[REC_W*pos+SMP_REC_NOT_ISO];
    end
  endgenerate

  // COUNT TREES
  // Heap order, node j sums nodes 2j and 2j+1, and the leaves sit at TREE + pos.
  // The removed tree saturates at two, as {two or more, any}.
  wire [SLICE_CNT_W*2*TREE-1:0] acc_iso_node;
  wire [2*2*TREE-1:0] acc_rem_node;
  genvar node;

  generate
    for (node = TREE; node < 2 * TREE; node = node + 1) begin : g_leaf
      if (node - TREE < KPS) begin : g_bit
        assign acc_iso_node[SLICE_CNT_W*node+:SLICE_CNT_W] = {
          {(SLICE_CNT_W - 1) {1'b0}}, acc_not_iso[node-TREE]
        };
        assign acc_rem_node[2*node+:2] = {1'b0, dec_slice_rem_q[node-TREE]};
      end else begin : g_none
        assign acc_iso_node[SLICE_CNT_W*node+:SLICE_CNT_W] = {SLICE_CNT_W{1'b0}};
        assign acc_rem_node[2*node+:2] = 2'b00;
      end
    end
    for (node = 1; node < TREE; node = node + 1) begin : g_node
      wire [1:0] left = acc_rem_node[2*(2*node)+:2];
      wire [1:0] right = acc_rem_node[2*(2*node+1)+:2];
      assign acc_iso_node[SLICE_CNT_W*node+:SLICE_CNT_W] =
          acc_iso_node[SLICE_CNT_W*(2*node)+:SLICE_CNT_W] +
          acc_iso_node[SLICE_CNT_W*(2*node+1)+:SLICE_CNT_W];
      assign acc_rem_node[2*node+:2] = {
        left[1] | right[1] | (left[0] & right[0]), left[0] | right[0]
      };
    end
    assign acc_iso_node[SLICE_CNT_W-1:0] = {SLICE_CNT_W{1'b0}};
    assign acc_rem_node[1:0] = 2'b00;
  endgenerate

  // PT LINK
  // A key position belongs to the chosen link in at most one slice, and the
  // four slots of the link are gathered by slot number.
  wire [KPS-1:0] acc_pick;
  reg [15:0] acc_slot_pt;

  generate
    for (pos = 0; pos < KPS; pos = pos + 1) begin : g_pick
      wire [3:0] hit;
      for (k = 0; k < SMP_NUM_SLICES; k = k + 1) begin : g_slice
        localparam integer LINK = pos_link(pos, k);
        assign hit[k] = step_q[k] && (rate_link_q == LINK[6:0]);
      end
      assign acc_pick[pos] = |hit;
    end
  endgenerate

  integer p;

  always @(*) begin
    acc_slot_pt = 16'd0;
    for (p = 0; p < KPS; p = p + 1) begin
      acc_slot_pt[4*pos_slot(p)+:4] = acc_slot_pt[4*pos_slot(p)+:4] |
          ({4{acc_pick[p]}} & acc_pt[4*p+:4]);
    end
  end

  // REGISTERED COUNTS
  reg [SLICE_CNT_W-1:0] acc_iso_q;
  reg [15:0] acc_slot_pt_q;
  reg [1:0] acc_rem_q;  // removed keys of the crossing, {two or more, any}
  wire [1:0] acc_rem_slice = acc_rem_node[3:2];

  always @(posedge clk_sys) begin
    acc_iso_q <= acc_iso_node[SLICE_CNT_W+:SLICE_CNT_W];
    acc_slot_pt_q <= acc_slot_pt;
    if (step_q[0]) acc_rem_q <= acc_rem_slice;
    else if (|step_q[3:1]) begin
      acc_rem_q <= {
        acc_rem_q[1] | acc_rem_slice[1] | (acc_rem_q[0] & acc_rem_slice[0]),
        acc_rem_q[0] | acc_rem_slice[0]
      };
    end
  end

  // INCREMENTS
  // Every counter has one increment of up to 9 bits, applied in the cycle
  // of its source.
  localparam integer INC_W = 9;
  wire [INC_W*NCNT-1:0] acc_inc;
  genvar i;

  function [2:0] ones4;
    input [3:0] bits;
    begin
      ones4 = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  generate
    for (i = 0; i < SMP_NL; i = i + 1) begin : g_link_inc
      localparam integer SLICE = link_slice(i);
      localparam integer FIRST = link_first_pos(i);
      localparam integer SLOTS = (i < NUM_BARREL) ? SMP_CAND_BARREL : SMP_CAND_ENDCAP;
      wire [3:0] used = {{(4 - SLOTS) {1'b0}}, acc_used[FIRST+:SLOTS]};
      wire [3:0] removed = {{(4 - SLOTS) {1'b0}}, dec_slice_rem_q[FIRST+:SLOTS]};
      wire on = rate_count_q && step_q[SLICE];
      assign acc_inc[INC_W*(SMP_RATE_IX_USED+i)+:INC_W] = on ? {6'd0, ones4(used)} : {INC_W{1'b0}};
      assign acc_inc[INC_W*(SMP_RATE_IX_REMOVED+i)+:INC_W] = on ? {6'd0, ones4(
          removed
      )} : {INC_W{1'b0}};
    end

    for (i = 0; i < SMP_NUM_THR; i = i + 1) begin : g_thr_inc
      localparam [3:0] CODE = i + 1;
      wire [2:0] count = mlt_count_q[SMP_MULT_W*i+:SMP_MULT_W];
      wire [3:0] pt_hits = {
        acc_slot_pt_q[12+:4] == CODE,
        acc_slot_pt_q[8+:4] == CODE,
        acc_slot_pt_q[4+:4] == CODE,
        acc_slot_pt_q[0+:4] == CODE
      };
      assign acc_inc[INC_W*(SMP_RATE_IX_MULT1+i)+:INC_W] = {8'd0, acc_last_on && (|count)};
      assign acc_inc[INC_W*(SMP_RATE_IX_MULT2+i)+:INC_W] = {8'd0, acc_last_on && (|count[2:1])};
      assign acc_inc[INC_W*(SMP_RATE_IX_PT+i)+:INC_W] = acc_late_on ? {6'd0, ones4(
          pt_hits
      )} : {INC_W{1'b0}};
    end
  endgenerate

  assign acc_inc[INC_W*SMP_RATE_IX_XINGS+:INC_W] = {8'd0, acc_last_on};
  assign acc_inc[INC_W*SMP_RATE_IX_REMOVED_ONE+:INC_W] = {
    8'd0, acc_last_on && (acc_rem_q == 2'b01)
  };
  assign acc_inc[INC_W*SMP_RATE_IX_REMOVED_MANY+:INC_W] = {8'd0, acc_last_on && acc_rem_q[1]};
  assign acc_inc[INC_W*SMP_RATE_IX_NOT_ISO+:INC_W] = acc_late_on ?
      {{(INC_W - SLICE_CNT_W) {1'b0}}, acc_iso_q} : {INC_W{1'b0}};
  assign acc_inc[INC_W*SMP_RATE_IX_XL_USED+:INC_W] = {8'd0, acc_last_on && xch_used[0]};
  assign acc_inc[INC_W*SMP_RATE_IX_XU_USED+:INC_W] = {8'd0, acc_last_on && xch_used[1]};

  // TAKE SELECT
  wire [SMP_RATE_WORDS-1:0] acc_take_hit;
  genvar w;

  generate
    for (w = 0; w < SMP_RATE_WORDS; w = w + 1) begin : g_hit
      assign acc_take_hit[w] = rate_take && (rate_take_word == w[WORD_W-1:0]);
    end
  endgenerate

  // ACCUMULATORS
  // A taken accumulator restarts from the increment of the same cycle. The
  // clear at the start of an interval needs no increment, since none lands
  // in cycle 0.
  wire [2*NCNT*ACC_MAX_W-1:0] acc_value;
  genvar set;

  generate
    for (i = 0; i < NCNT; i = i + 1) begin : g_cnt
      localparam integer W = acc_width(i);
      localparam integer WORD = (i < SMP_RATE_MAIN_CNT) ? i / 2 : i - SMP_RATE_MAIN_CNT;
      wire [INC_W+W-1:0] inc = {{W{1'b0}}, acc_inc[INC_W*i+:INC_W]};

      for (set = 0; set < 2; set = set + 1) begin : g_set
        reg [W-1:0] acc_q;
        wire taken = acc_take_hit[WORD] && (rate_take_set == set);
        wire [W-1:0] base = taken ? {W{1'b0}} : acc_q;
        wire [W-1:0] add = (rate_set_q == set) ? inc[W-1:0] : {W{1'b0}};

        always @(posedge clk_sys) begin
          if (rate_acc_clear) acc_q <= {W{1'b0}};
          else acc_q <= base + add;
        end

        assign acc_value[ACC_MAX_W*(2*i+set)+:ACC_MAX_W] = {{(ACC_MAX_W - W) {1'b0}}, acc_q};
      end
    end
  endgenerate

  // TAKE
  // The set is chosen per counter with a constant part-select on each side,
  // because an index computed from rate_take_set becomes a shifter across
  // every accumulator in synthesis.
  reg [LANE_W-1:0] acc_take;
  reg [ACC_MAX_W-1:0] acc_pick_value;
  integer c;

  always @(*) begin
    acc_take = {LANE_W{1'b0}};
    for (c = 0; c < NCNT; c = c + 1) begin
      acc_pick_value = rate_take_set ? acc_value[ACC_MAX_W*(2*c+1)+:ACC_MAX_W] :
          acc_value[ACC_MAX_W*(2*c)+:ACC_MAX_W];
      if (c < SMP_RATE_MAIN_CNT) begin
        acc_take[ACC_MAX_W*(c%2)+:ACC_MAX_W] = acc_take[ACC_MAX_W*(c%2)+:ACC_MAX_W] |
            ({ACC_MAX_W{acc_take_hit[c/2]}} & acc_pick_value);
      end else begin
        acc_take[ACC_MAX_W*2+:ACC_MAX_W] = acc_take[ACC_MAX_W*2+:ACC_MAX_W] |
            ({ACC_MAX_W{acc_take_hit[c-SMP_RATE_MAIN_CNT]}} & acc_pick_value);
      end
    end
  end

  always @(posedge clk_sys) begin
    acc_take_q <= acc_take;
  end

endmodule
