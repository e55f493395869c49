// Derandomizer data memory and the AXI4-Stream readout of stored events.
module smp_l1_ro #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16,
    parameter integer MEM_W = 256,
    parameter integer PAIRS0 = 3,
    parameter integer COLS0 = 1,  // codewords of record word 0
    parameter integer COLS1 = 1  // codewords of record word 1
) (
    clk_sys,
    rst_sys_n,
    l1_dm_wr,
    l1_dm_wr_addr,
    l1_dm_wdata,
    l1_head_ready,
    l1_head_slot,
    l1_head_win,
    l1_head_unwritten,
    l1_head_beat,
    l1_ro_pop,
    l1_ro_last_xfer,
    l1_par_err_q,
    ro_tdata,
    ro_tvalid,
    ro_tready,
    ro_tlast
);

  `include "smp_defs.vh"
  `include "smp_build.vh"

  localparam integer REC_W = SMP_REC_W;
  localparam integer PAIR_W = 2 * REC_W;
  localparam integer PAIRS = SMP_NUM_OUT / 2;
  localparam integer INFO_BEAT = PAIRS;  // TX1 word 0
  localparam integer USED_BEAT = PAIRS + 1;  // TX1 words 1 and 2
  localparam integer RB = (SMP_NL > SMP_TX_W) ? PAIRS + 3 : PAIRS + 2;  // beats per record
  localparam [3:0] LAST_BEAT = RB[3:0] - 4'd1;
  localparam integer TX1_BCID_LSB = 52;
  localparam integer USED_W = 2 * SMP_TX_W;
  localparam integer COL_W = 256;
  localparam integer DATA_W = 247;
  localparam integer COLS = MEM_W / COL_W;
  localparam integer INFO_W = SMP_BCID_W + SMP_MULT_VEC_W;
  localparam USED0 = PAIR_W * (PAIRS - PAIRS0) + SMP_NL > COLS * DATA_W;  // used-link map in word 0
  localparam integer USED_LSB = USED0 ? PAIR_W * PAIRS0 + INFO_W : PAIR_W * (PAIRS - PAIRS0);
  localparam integer XCH_LSB = PAIR_W * PAIRS0 + INFO_W + (USED0 ? SMP_NL : 0);  // after the map
  localparam integer WORD1_FIRST = (PAIRS0 < PAIRS) ? PAIRS0 : USED_BEAT;  // first beat of word 1
  localparam [3:0] WORD1_BEAT = WORD1_FIRST[3:0];

  // BEAT KINDS
  localparam [1:0] KIND_HEADER = 2'd0;
  localparam [1:0] KIND_ZERO = 2'd1;
  localparam [1:0] KIND_DATA = 2'd2;

  input clk_sys;
  input rst_sys_n;
  input l1_dm_wr;
  input [5:0] l1_dm_wr_addr;
  input [MEM_W-1:0] l1_dm_wdata;
  input l1_head_ready;
  input [2:0] l1_head_slot;
  input [1:0] l1_head_win;
  input [1:0] l1_head_unwritten;
  input [SMP_TX_W-1:0] l1_head_beat;
  output l1_ro_pop;
  output l1_ro_last_xfer;
  output [COLS-1:0] l1_par_err_q;
  output [SMP_TX_W-1:0] ro_tdata;
  output ro_tvalid;
  input ro_tready;
  output ro_tlast;

  `include "smp_cand_field.vh"

  // Word of the record that holds a beat
  function beat_word;
    input [3:0] beat;
    begin
      if (beat == INFO_BEAT[3:0]) beat_word = 1'b0;
      else if (beat >= USED_BEAT[3:0]) beat_word = !USED0;
      else beat_word = (beat >= PAIRS0[3:0]);
    end
  endfunction

  // OUTPUT QUEUE
  // Three entries, entry 0 drives the port. A beat is issued only while at
  // most two entries are taken or in flight, so the beat that lands one cycle
  // after its memory read always finds room and ro_tready reaches no memory
  // control. With ro_tready high one entry holds the beat being sent and one
  // the beat in flight, so the third keeps one beat per cycle going.
  reg [2:0] ro_valid_q;  // entries taken, entry 0 first
  reg [2:0] ro_last_q;
  reg [SMP_TX_W-1:0] ro_data0_q;
  reg [SMP_TX_W-1:0] ro_data1_q;
  reg [SMP_TX_W-1:0] ro_data2_q;
  reg ro_fly_q;  // issued in the previous cycle, lands now
  reg [1:0] ro_fly_kind_q;
  reg [3:0] ro_fly_beat_q;
  reg ro_fly_last_q;

  wire ro_space = !ro_valid_q[2] && !(ro_valid_q[1] && ro_fly_q);
  wire ro_pop_out = ro_valid_q[0] && ro_tready;

  // ISSUE
  reg ro_header_q;  // the header of the head event goes next
  reg [1:0] ro_rec_q;
  reg [3:0] ro_beat_q;

  wire ro_rec_zero = (ro_rec_q < l1_head_unwritten);
  wire ro_needs_mem = !ro_header_q && !ro_rec_zero;
  wire ro_issue = l1_head_ready && ro_space && !(ro_needs_mem && l1_dm_wr);
  wire ro_rec_end = (ro_beat_q == LAST_BEAT);
  wire ro_event_end = !ro_header_q && ro_rec_end && (ro_rec_q == l1_head_win - 2'd1);

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      ro_header_q <= 1'b1;
      ro_rec_q <= 2'd0;
      ro_beat_q <= 4'd0;
      ro_fly_q <= 1'b0;
      ro_fly_kind_q <= KIND_HEADER;
      ro_fly_beat_q <= 4'd0;
      ro_fly_last_q <= 1'b0;
    end else begin
      ro_fly_q <= ro_issue;
      if (ro_issue) begin
        ro_fly_kind_q <= ro_header_q ? KIND_HEADER : ro_rec_zero ? KIND_ZERO : KIND_DATA;
        ro_fly_beat_q <= ro_beat_q;
        ro_fly_last_q <= ro_event_end;
        if (ro_header_q) begin
          ro_header_q <= 1'b0;
          ro_rec_q <= 2'd0;
          ro_beat_q <= 4'd0;
        end else if (ro_rec_end) begin
          ro_header_q <= ro_event_end;
          ro_rec_q <= ro_rec_q + 2'd1;
          ro_beat_q <= 4'd0;
        end else begin
          ro_beat_q <= ro_beat_q + 4'd1;
        end
      end
    end
  end

  // DATA MEMORY
  // 8 slots of three records, two words each, at {slot, record, word}. The
  // copy owns the memory in its write cycles.
  wire [5:0] ro_rd_addr = {l1_head_slot, ro_rec_q, beat_word(ro_beat_q)};
  wire [MEM_W-1:0] ro_rdata;

  smp_ram_sp #(
      .DEPTH(64),
      .WIDTH(MEM_W),
      .AW   (6)
  ) u_data_ram (
      .clk  (clk_sys),
      .ce   (l1_dm_wr | (ro_issue & ro_needs_mem)),
      .we   (l1_dm_wr),
      .addr (l1_dm_wr ? l1_dm_wr_addr : ro_rd_addr),
      .wdata(l1_dm_wdata),
      .rdata(ro_rdata)
  );

  // PARITY CHECK
  // A word is checked at its first beat only, which is read once per event
  // whatever ro_tready does.
  wire ro_fly_data = ro_fly_q && (ro_fly_kind_q == KIND_DATA);
  wire ro_fly_word = beat_word(ro_fly_beat_q);
  wire ro_par_check = ro_fly_data && ((ro_fly_beat_q == 4'd0) || (ro_fly_beat_q == WORD1_BEAT));
  wire [COLS-1:0] ro_par_err;
  reg [COLS-1:0] ro_par_err_q;
  genvar col;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_par
      wire live = ro_fly_word ? (col < COLS1) : (col < COLS0);
      assign ro_par_err[col] = ro_par_check && live && (^ro_rdata[col*COL_W+:COL_W]);
    end
  endgenerate

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) ro_par_err_q <= {COLS{1'b0}};
    else ro_par_err_q <= ro_par_err;
  end

  // COLUMN DATA
  // Data bits continue from one column into the next below the check bits.
  wire [COLS*DATA_W-1:0] ro_rbits;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_data
      assign ro_rbits[col*DATA_W+:DATA_W] = ro_rdata[col*COL_W+:DATA_W];
    end
  endgenerate

  // BEAT MULTIPLEXER
  wire [SMP_TX_W-1:0] ro_info_beat;
  wire [USED_W-1:0] ro_used_words;
  reg [SMP_TX_W-1:0] ro_data_beat;
  integer b;

  assign ro_info_beat = {
    ro_rbits[PAIR_W*PAIRS0+SMP_MULT_VEC_W+:SMP_BCID_W],
    {(TX1_BCID_LSB - SMP_TX1_PLAYBACK - 1) {1'b0}},
    ro_rbits[XCH_LSB+SMP_XCH_ENDS],
    ro_rbits[XCH_LSB+:SMP_XCH_ENDS],
    ro_rbits[PAIR_W*PAIRS0+:SMP_MULT_VEC_W]
  };
  assign ro_used_words = {{(USED_W - SMP_NL) {1'b0}}, ro_rbits[USED_LSB+:SMP_NL]};

  always @* begin
    ro_data_beat = {SMP_TX_W{1'b0}};
    for (b = 0; b < PAIRS; b = b + 1) begin
      if (ro_fly_beat_q == b[3:0]) begin
        if (b < PAIRS0) begin
          ro_data_beat = {
            smp_cand_field(ro_rbits[PAIR_W*b+REC_W+:REC_W]),
            smp_cand_field(ro_rbits[PAIR_W*b+:REC_W])
          };
        end else begin
          ro_data_beat = {
            smp_cand_field(ro_rbits[PAIR_W*(b-PAIRS0)+REC_W+:REC_W]),
            smp_cand_field(ro_rbits[PAIR_W*(b-PAIRS0)+:REC_W])
          };
        end
      end
    end
    if (ro_fly_beat_q == INFO_BEAT[3:0]) ro_data_beat = ro_info_beat;
    if (ro_fly_beat_q == USED_BEAT[3:0]) ro_data_beat = ro_used_words[SMP_TX_W-1:0];
    if (ro_fly_beat_q == USED_BEAT[3:0] + 4'd1) ro_data_beat = ro_used_words[USED_W-1:SMP_TX_W];
  end

  wire [SMP_TX_W-1:0] ro_land_data = (ro_fly_kind_q == KIND_HEADER) ? l1_head_beat :
      (ro_fly_kind_q == KIND_DATA) ? ro_data_beat : {SMP_TX_W{1'b0}};

  // OUTPUT REGISTERS
  // Entries move down on a transfer, and the landing beat takes the first
  // free entry after the move.
  wire [2:0] ro_kept_valid = ro_pop_out ? {1'b0, ro_valid_q[2:1]} : ro_valid_q;
  wire [2:0] ro_kept_last = ro_pop_out ? {1'b0, ro_last_q[2:1]} : ro_last_q;
  wire [SMP_TX_W-1:0] ro_kept_data0 = ro_pop_out ? ro_data1_q : ro_data0_q;
  wire [SMP_TX_W-1:0] ro_kept_data1 = ro_pop_out ? ro_data2_q : ro_data1_q;
  wire [2:0] ro_land_at = {ro_kept_valid[1], ro_kept_valid[0], 1'b1} & ~ro_kept_valid &
      {3{ro_fly_q}};

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      ro_valid_q <= 3'd0;
      ro_last_q  <= 3'd0;
    end else begin
      ro_valid_q <= ro_kept_valid | ro_land_at;
      ro_last_q  <= (ro_kept_last & ro_kept_valid) | (ro_land_at & {3{ro_fly_last_q}});
    end
  end

  always @(posedge clk_sys) begin
    ro_data0_q <= ro_kept_valid[0] ? ro_kept_data0 : ro_land_data;
    ro_data1_q <= ro_kept_valid[1] ? ro_kept_data1 : ro_land_data;
    ro_data2_q <= ro_kept_valid[2] ? ro_data2_q : ro_land_data;
  end

  assign l1_par_err_q = ro_par_err_q;
  assign l1_ro_pop = ro_issue && ro_event_end;
  assign l1_ro_last_xfer = ro_pop_out && ro_last_q[0];
  assign ro_tdata = ro_data0_q;
  assign ro_tvalid = ro_valid_q[0];
  assign ro_tlast = ro_last_q[0];

endmodule
