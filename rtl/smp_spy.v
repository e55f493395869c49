// Snapshot and playback memory of one group of eight links.
module smp_spy #(
    parameter integer NUM_BARREL = 32,
    parameter integer NUM_ENDCAP = 72
) (
    clk_sys,
    rst_sys_n,
    tim_run,
    tim_phase,
    tim_bc,
    cfg_bc_load,
    lnk_rd_cand_b,
    lnk_rd_cand_e,
    lnk_frame_good,
    dec_admit_q,
    rbus_addr,
    rbus_wdata,
    rbus_wmask,
    rbus_write,
    rbus_spy_req,
    rbus_spy_win,
    spy_ack,
    rbus_spy_rdata,
    rbus_spy_refuse,
    spy_irq,
    spy_play_q,
    spy_next_q,
    spy_pat_q,
    spy_valid_q,
    spy_next_valid_q,
    spy_played_q
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  localparam integer GROUP_LINKS = 8;
  localparam integer NGROUPS = SMP_NL / GROUP_LINKS;
  localparam integer BARREL_GROUPS = NUM_BARREL / GROUP_LINKS;
  localparam integer WORD_W = 64;
  localparam integer PAT_W = GROUP_LINKS * WORD_W;
  localparam integer FLAGS_W = SMP_SPY_FLAGS_W;
  localparam integer ENTRY_W = 5;  // 32 entries
  localparam [4:0] GROUP_COUNT = NGROUPS[4:0];

  // REGISTERS, word addresses inside the region
  localparam [15:0] OFS_CFG = SMP_SPY_CFG - SMP_SPY_BASE;
  localparam [15:0] OFS_BCID = SMP_SPY_BCID - SMP_SPY_BASE;
  localparam [15:0] OFS_LEN = SMP_SPY_LEN - SMP_SPY_BASE;
  localparam [15:0] OFS_CMD = SMP_SPY_CMD - SMP_SPY_BASE;
  localparam [15:0] OFS_STATUS = SMP_SPY_STATUS - SMP_SPY_BASE;
  localparam [15:0] OFS_STICKY = SMP_SPY_STICKY - SMP_SPY_BASE;
  localparam [9:0] REG_CFG = OFS_CFG[11:2];
  localparam [9:0] REG_BCID = OFS_BCID[11:2];
  localparam [9:0] REG_LEN = OFS_LEN[11:2];
  localparam [9:0] REG_CMD = OFS_CMD[11:2];
  localparam [9:0] REG_STATUS = OFS_STATUS[11:2];
  localparam [9:0] REG_STICKY = OFS_STICKY[11:2];
  localparam [4:0] WIN_FLAGS = SMP_SPY_MEM_FLAGS_OFFSET[6:2];  // word of the flags inside an entry

  // Window read kinds
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_LOW = 2'd1;
  localparam [1:0] KIND_HIGH = 2'd2;
  localparam [1:0] KIND_FLAGS = 2'd3;

  input clk_sys;
  input rst_sys_n;
  input tim_run;
  input [3:0] tim_phase;
  input [SMP_BCID_W-1:0] tim_bc;
  input [SMP_BCID_W-1:0] cfg_bc_load;
  input [32*NUM_BARREL-1:0] lnk_rd_cand_b;
  input [64*NUM_ENDCAP-1:0] lnk_rd_cand_e;
  input [SMP_NL-1:0] lnk_frame_good;
  input [SMP_NL-1:0] dec_admit_q;
  input [SMP_RBUS_AW-1:0] rbus_addr;
  input [31:0] rbus_wdata;
  input [31:0] rbus_wmask;
  input rbus_write;
  input rbus_spy_req;
  input rbus_spy_win;
  output spy_ack;
  output [31:0] rbus_spy_rdata;
  output rbus_spy_refuse;
  output spy_irq;
  output [NGROUPS-1:0] spy_play_q;
  output [NGROUPS-1:0] spy_next_q;
  output [PAT_W-1:0] spy_pat_q;
  output [GROUP_LINKS-1:0] spy_valid_q;
  output [GROUP_LINKS-1:0] spy_next_valid_q;
  output spy_played_q;

  // CROSSING CYCLES
  // The memory belongs to the running mode in cycles 1 to 8, one candidate
  // word a cycle, and the flags word goes with word 0.
  wire spy_cycle0 = tim_run && (tim_phase == 4'd0);
  wire spy_cycle1 = tim_run && (tim_phase == 4'd1);
  wire spy_cycle2 = tim_run && (tim_phase == 4'd2);
  wire spy_cycle8 = tim_run && (tim_phase == 4'd8);
  wire spy_cycle9 = tim_run && (tim_phase == 4'd9);
  wire spy_cycle10 = tim_run && (tim_phase == SMP_PHASE_LAST[3:0]);
  wire spy_mem_cycle = tim_run && (tim_phase >= 4'd1) && (tim_phase <= 4'd8);
  wire spy_fill_cycle = tim_run && (tim_phase >= 4'd2) && (tim_phase <= 4'd9);
  wire [2:0] spy_mem_word = tim_phase[2:0] - 3'd1;

  // STATE
  reg [1:0] spy_state_q;
  reg spy_cap_on_q;  // this crossing is being written
  reg spy_rd_on_q;  // the next entry is being read ahead
  reg spy_stop_q;  // STOP taken, the mode ends at the end of its crossing
  wire spy_idle = spy_state_q == SMP_SPY_STATE_IDLE;
  wire spy_recording = spy_state_q == SMP_SPY_STATE_RECORDING;
  wire spy_waiting = spy_state_q == SMP_SPY_STATE_WAITING;
  wire spy_playing = spy_state_q == SMP_SPY_STATE_PLAYING;

  // CONFIGURATION
  reg [3:0] spy_group_q;
  reg [NGROUPS-1:0] spy_sel_q;  // one-hot GROUP
  reg spy_trig_bcid_q;
  reg spy_trig_err_q;
  reg spy_start_bcid_q;
  reg spy_loop_q;
  reg [4:0] spy_post_q;
  reg [SMP_BCID_W-1:0] spy_bcid_q;
  reg [5:0] spy_len_q;

  wire [31:0] spy_cfg_word;
  assign spy_cfg_word = {
    11'd0,
    spy_post_q,
    2'd0,
    spy_loop_q,
    spy_start_bcid_q,
    2'd0,
    spy_trig_err_q,
    spy_trig_bcid_q,
    4'd0,
    spy_group_q
  };
  wire [31:0] spy_cfg_new = (spy_cfg_word & ~rbus_wmask) | (rbus_wdata & rbus_wmask);
  wire [3:0] spy_group_new = spy_cfg_new[SMP_SPY_CFG_GROUP_LSB+:4];
  wire spy_cfg_bad = {1'b0, spy_group_new} >= GROUP_COUNT;
  wire [SMP_BCID_W-1:0] spy_bcid_new = (spy_bcid_q & ~rbus_wmask[SMP_BCID_W-1:0]) |
      (rbus_wdata[SMP_BCID_W-1:0] & rbus_wmask[SMP_BCID_W-1:0]);
  wire [5:0] spy_len_new = (spy_len_q & ~rbus_wmask[5:0]) | (rbus_wdata[5:0] & rbus_wmask[5:0]);
  wire spy_len_bad = (spy_len_new == 6'd0) || (spy_len_new > 6'd32);

  // BUS DECODE
  wire spy_at_cfg = rbus_addr == REG_CFG;
  wire spy_at_bcid = rbus_addr == REG_BCID;
  wire spy_at_len = rbus_addr == REG_LEN;
  wire spy_at_cmd = rbus_addr == REG_CMD;
  wire spy_reg_cfg = !rbus_spy_win && spy_at_cfg;
  wire spy_reg_bcid = !rbus_spy_win && spy_at_bcid;
  wire spy_reg_len = !rbus_spy_win && spy_at_len;
  wire spy_reg_cmd = !rbus_spy_win && spy_at_cmd;
  wire spy_reg_sticky = !rbus_spy_win && (rbus_addr == REG_STICKY);

  wire [3:0] spy_cmd = rbus_wdata[3:0] & rbus_wmask[3:0];
  wire spy_cmd_arm = spy_cmd[SMP_SPY_CMD_ARM];
  wire spy_cmd_trig = spy_cmd[SMP_SPY_CMD_TRIG];
  wire spy_cmd_play = spy_cmd[SMP_SPY_CMD_PLAY];
  wire spy_cmd_stop = spy_cmd[SMP_SPY_CMD_STOP];
  wire spy_cmd_bad = ((spy_cmd_arm || spy_cmd_play) && !spy_idle) || (spy_cmd_arm && spy_cmd_play);

  wire [ENTRY_W-1:0] spy_win_entry = rbus_addr[9:5];
  wire [4:0] spy_win_word = rbus_addr[4:0];
  wire spy_win_cand = !spy_win_word[4];
  wire spy_win_flags = spy_win_word == WIN_FLAGS;
  wire [2:0] spy_win_link = spy_win_word[3:1];
  wire spy_win_high = spy_win_word[0];

  // HANDSHAKE
  // Registers and window writes are acked in the first access cycle. A
  // window read issues the macro read there and is acked in the next cycle.
  reg spy_wrd_pend_q;  // second access cycle of a window read
  reg spy_wrd_refuse_q;
  reg [1:0] spy_wrd_kind_q;

  wire spy_wrd_start = rbus_spy_req && rbus_spy_win && !rbus_write && !spy_wrd_pend_q;

  // The window select arrives late, so it only chooses between the two
  // refusals, and the register refusal decodes the address without it.
  wire spy_reg_refuse = rbus_write && ((spy_at_cfg && (!spy_idle || spy_cfg_bad)) ||
                                       (spy_at_bcid && !spy_idle) ||
                                       (spy_at_len && (!spy_idle || spy_len_bad)) ||
                                       (spy_at_cmd && spy_cmd_bad));
  wire spy_win_refuse = rbus_write ? !spy_idle : spy_wrd_refuse_q;
  wire spy_refuse = rbus_spy_win ? spy_win_refuse : spy_reg_refuse;

  assign spy_ack = !rbus_spy_win || rbus_write || spy_wrd_pend_q;
  assign rbus_spy_refuse = spy_refuse;

  wire spy_wr = rbus_spy_req && rbus_write && !spy_refuse;  // applied at this edge
  wire spy_wr_cfg = spy_wr && spy_reg_cfg;
  wire spy_wr_bcid = spy_wr && spy_reg_bcid;
  wire spy_wr_len = spy_wr && spy_reg_len;
  wire spy_wr_cmd = spy_wr && spy_reg_cmd;
  wire spy_wr_win = spy_wr && rbus_spy_win;
  wire spy_clr_done = spy_wr && spy_reg_sticky && rbus_wdata[SMP_SPY_STICKY_DONE] &&
      rbus_wmask[SMP_SPY_STICKY_DONE];

  wire spy_arm = spy_wr_cmd && spy_cmd_arm;
  wire spy_play = spy_wr_cmd && spy_cmd_play;
  wire spy_stop_wr = spy_wr_cmd && spy_cmd_stop && !spy_idle;
  wire spy_stop = spy_stop_wr || spy_stop_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_wrd_pend_q   <= 1'b0;
      spy_wrd_refuse_q <= 1'b0;
      spy_wrd_kind_q   <= KIND_NONE;
    end else begin
      spy_wrd_pend_q <= spy_wrd_start;
      if (spy_wrd_start) begin
        spy_wrd_refuse_q <= !spy_idle;
        if (spy_win_cand) spy_wrd_kind_q <= spy_win_high ? KIND_HIGH : KIND_LOW;
        else spy_wrd_kind_q <= spy_win_flags ? KIND_FLAGS : KIND_NONE;
      end
    end
  end

  // CONFIGURATION REGISTERS
  integer g;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_group_q <= 4'd0;
      spy_sel_q <= {{(NGROUPS - 1) {1'b0}}, 1'b1};
      spy_trig_bcid_q <= 1'b0;
      spy_trig_err_q <= 1'b0;
      spy_start_bcid_q <= 1'b0;
      spy_loop_q <= 1'b0;
      spy_post_q <= 5'd0;
      spy_bcid_q <= {SMP_BCID_W{1'b0}};
      spy_len_q <= SMP_SPY_LEN_RESET;
    end else begin
      if (spy_wr_cfg) begin
        spy_group_q <= spy_group_new;
        for (g = 0; g < NGROUPS; g = g + 1) spy_sel_q[g] <= spy_group_new == g[3:0];
        spy_trig_bcid_q <= spy_cfg_new[SMP_SPY_CFG_TRIG_BCID];
        spy_trig_err_q <= spy_cfg_new[SMP_SPY_CFG_TRIG_ERR];
        spy_start_bcid_q <= spy_cfg_new[SMP_SPY_CFG_START];
        spy_loop_q <= spy_cfg_new[SMP_SPY_CFG_LOOP];
        spy_post_q <= spy_cfg_new[SMP_SPY_CFG_POST_LSB+:5];
      end
      if (spy_wr_bcid) spy_bcid_q <= spy_bcid_new;
      if (spy_wr_len) spy_len_q <= spy_len_new;
    end
  end

  // GROUP SELECTION
  // The capture register takes an AND-OR of the cycle-0 slot reads by the
  // registered one-hot select, which costs 512 flops against a whole cycle-1
  // copy of every link word.
  wire [NGROUPS*PAT_W-1:0] spy_group_words;
  genvar gv, lv;

  generate
    for (gv = 0; gv < NGROUPS; gv = gv + 1) begin : g_group
      for (lv = 0; lv < GROUP_LINKS; lv = lv + 1) begin : g_link
        if (gv < BARREL_GROUPS) begin : g_barrel
          assign spy_group_words[PAT_W*gv+WORD_W*lv+:WORD_W] = {
            32'd0, lnk_rd_cand_b[32*(GROUP_LINKS*gv+lv)+:32]
          };
        end else begin : g_endcap
          assign spy_group_words[PAT_W*gv+WORD_W*lv+:WORD_W] =
              lnk_rd_cand_e[64*(GROUP_LINKS*gv+lv-NUM_BARREL)+:64];
        end
      end
    end
  endgenerate

  reg [PAT_W-1:0] spy_cap_words;
  reg [GROUP_LINKS-1:0] spy_grp_good;
  reg [GROUP_LINKS-1:0] spy_grp_admit;

  always @(*) begin
    spy_cap_words = {PAT_W{1'b0}};
    spy_grp_good  = {GROUP_LINKS{1'b0}};
    spy_grp_admit = {GROUP_LINKS{1'b0}};
    for (g = 0; g < NGROUPS; g = g + 1) begin
      spy_cap_words = spy_cap_words | ({PAT_W{spy_sel_q[g]}} & spy_group_words[PAT_W*g+:PAT_W]);
      spy_grp_good = spy_grp_good |
          ({GROUP_LINKS{spy_sel_q[g]}} & lnk_frame_good[GROUP_LINKS*g+:GROUP_LINKS]);
      spy_grp_admit = spy_grp_admit |
          ({GROUP_LINKS{spy_sel_q[g]}} & dec_admit_q[GROUP_LINKS*g+:GROUP_LINKS]);
    end
  end

  // MEMORIES
  reg spy_cand_ce;
  reg spy_cand_we;
  reg [7:0] spy_cand_addr;
  reg [WORD_W-1:0] spy_cand_wdata;
  wire [WORD_W-1:0] spy_cand_rdata;
  reg spy_flags_ce;
  reg spy_flags_we;
  reg [5:0] spy_flags_addr;
  reg [FLAGS_W-1:0] spy_flags_wdata;
  wire [FLAGS_W-1:0] spy_flags_rdata;

  reg [PAT_W-1:0] spy_shift_q;  // capture and read-ahead register
  reg [63:0] spy_stage_q;
  reg [ENTRY_W-1:0] spy_entry_q;

  wire spy_own = (spy_cap_on_q || spy_rd_on_q) && spy_mem_cycle;
  wire spy_win_rd = spy_wrd_start && spy_idle;
  wire [31:0] spy_stage_low = (spy_stage_q[31:0] & ~rbus_wmask) | (rbus_wdata & rbus_wmask);
  wire [31:0] spy_stage_high = (spy_stage_q[63:32] & ~rbus_wmask) | (rbus_wdata & rbus_wmask);

  always @(*) begin
    spy_cand_ce = 1'b0;
    spy_cand_we = 1'b0;
    spy_cand_addr = {spy_win_entry, spy_win_link};
    spy_cand_wdata = {spy_stage_high, spy_stage_q[31:0]};
    spy_flags_ce = 1'b0;
    spy_flags_we = 1'b0;
    spy_flags_addr = {1'b0, spy_win_entry};
    spy_flags_wdata = spy_stage_low[FLAGS_W-1:0];
    if (spy_own) begin
      spy_cand_ce = 1'b1;
      spy_cand_we = spy_cap_on_q;
      spy_cand_addr = {spy_entry_q, spy_mem_word};
      spy_cand_wdata = spy_shift_q[WORD_W-1:0];
      spy_flags_ce = spy_cycle1;
      spy_flags_we = spy_cap_on_q;
      spy_flags_addr = {1'b0, spy_entry_q};
      spy_flags_wdata = {tim_bc, spy_grp_admit, spy_grp_good};
    end else begin
      spy_cand_ce  = (spy_win_rd && spy_win_cand) || (spy_wr_win && spy_win_cand && spy_win_high);
      spy_cand_we  = rbus_write;
      spy_flags_ce = (spy_win_rd || spy_wr_win) && spy_win_flags;
      spy_flags_we = rbus_write;
    end
  end

  smp_ram_sp #(
      .DEPTH(256),
      .WIDTH(WORD_W),
      .AW   (8)
  ) u_cand_ram (
      .clk  (clk_sys),
      .ce   (spy_cand_ce),
      .we   (spy_cand_we),
      .addr (spy_cand_addr),
      .wdata(spy_cand_wdata),
      .rdata(spy_cand_rdata)
  );

  smp_ram_sp #(
      .DEPTH(64),
      .WIDTH(FLAGS_W),
      .AW   (6)
  ) u_flags_ram (
      .clk  (clk_sys),
      .ce   (spy_flags_ce),
      .we   (spy_flags_we),
      .addr (spy_flags_addr),
      .wdata(spy_flags_wdata),
      .rdata(spy_flags_rdata)
  );

  // STAGING REGISTER
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_stage_q <= 64'd0;
    end else if (spy_wr_win) begin
      if (spy_win_cand && spy_win_high) spy_stage_q[63:32] <= spy_stage_high;
      else if (spy_win_cand || spy_win_flags) spy_stage_q[31:0] <= spy_stage_low;
    end
  end

  // CAPTURE AND READ-AHEAD REGISTER
  // Snapshot loads the group words at the end of cycle 0 and shifts one word
  // out to the memory in each of cycles 1 to 8. Playback shifts the read data
  // in at the top in cycles 2 to 9, so word 0 is at the bottom after the
  // eighth shift.
  // A STOP applied at the edge that ends cycle 0 comes after that cycle 0, so
  // it lets the crossing be written whole.
  wire spy_cap_go = spy_cycle0 && spy_recording && !spy_stop_q;
  wire spy_shift = (spy_cap_on_q && spy_mem_cycle) || (spy_rd_on_q && spy_fill_cycle);

  always @(posedge clk_sys) begin
    if (spy_cap_go) spy_shift_q <= spy_cap_words;
    else if (spy_shift) spy_shift_q <= {spy_cand_rdata, spy_shift_q[PAT_W-1:WORD_W]};
  end

  // SNAPSHOT TRIGGERS, CYCLE 1
  reg spy_triggered_q;
  reg spy_wrapped_q;
  reg [1:0] spy_src_q;
  reg [ENTRY_W-1:0] spy_trig_entry_q;
  reg [ENTRY_W-1:0] spy_last_entry_q;
  reg [4:0] spy_post_left_q;
  reg spy_cmd_pend_q;  // TRIG written, for the next crossing
  reg spy_cmd_hit_q;  // TRIG written before this crossing
  reg [GROUP_LINKS-1:0] spy_prev_admit_q;
  reg spy_done_q;

  wire spy_err = |((spy_grp_admit & ~spy_grp_good) | (spy_prev_admit_q & ~spy_grp_admit));
  wire spy_hit_bcid = spy_trig_bcid_q && (tim_bc == spy_bcid_q);
  wire spy_hit_err = spy_trig_err_q && spy_err;
  wire spy_hit = spy_cmd_hit_q || spy_hit_bcid || spy_hit_err;
  wire spy_trig_now = spy_cap_on_q && spy_cycle1 && !spy_triggered_q && spy_hit;
  wire spy_trig_wr = spy_wr_cmd && spy_cmd_trig && spy_recording && !spy_triggered_q;
  wire spy_rec_end = spy_cap_on_q && spy_cycle8;
  wire spy_rec_done = spy_rec_end && spy_triggered_q && (spy_post_left_q == 5'd0);

  // PLAYBACK
  reg spy_more_q;  // entries left to read in this pass
  reg spy_next_last_q;  // the next crossing plays the last entry of a single pass
  reg spy_play_last_q;
  reg [NGROUPS-1:0] spy_next_r;
  reg [NGROUPS-1:0] spy_play_r;
  reg spy_played_r;
  reg [PAT_W-1:0] spy_pat_r;
  reg [GROUP_LINKS-1:0] spy_valid_r;
  reg [GROUP_LINKS-1:0] spy_next_valid_r;

  wire spy_start_hit = spy_start_bcid_q ? (tim_bc == spy_bcid_q) : (tim_bc == cfg_bc_load);
  wire spy_rd_go = spy_cycle0 && !spy_stop_q &&
      ((spy_waiting && spy_start_hit) || (spy_playing && spy_more_q));
  wire spy_rd_end = spy_rd_on_q && spy_cycle9;
  wire [5:0] spy_entry_inc = {1'b0, spy_entry_q} + 6'd1;
  wire spy_entry_last = spy_entry_inc == spy_len_q;
  wire spy_play_end = spy_playing && spy_cycle10 && !(|spy_next_r);
  wire spy_play_done = spy_cycle10 && spy_play_last_q;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_state_q  <= SMP_SPY_STATE_IDLE;
      spy_cap_on_q <= 1'b0;
      spy_rd_on_q  <= 1'b0;
      spy_stop_q   <= 1'b0;
      spy_entry_q  <= {ENTRY_W{1'b0}};
      spy_more_q   <= 1'b0;
    end else begin
      if (spy_stop_wr) spy_stop_q <= 1'b1;

      // Commands
      if (spy_arm) begin
        spy_state_q <= SMP_SPY_STATE_RECORDING;
        spy_entry_q <= {ENTRY_W{1'b0}};
        spy_stop_q  <= 1'b0;
      end
      if (spy_play) begin
        spy_state_q <= SMP_SPY_STATE_WAITING;
        spy_entry_q <= {ENTRY_W{1'b0}};
        spy_more_q  <= 1'b1;
        spy_stop_q  <= 1'b0;
      end

      // Snapshot
      if (spy_cap_go) spy_cap_on_q <= 1'b1;
      if (spy_rec_end) begin
        spy_cap_on_q <= 1'b0;
        spy_entry_q  <= spy_entry_q + {{(ENTRY_W - 1) {1'b0}}, 1'b1};
      end
      if (spy_recording &&
          (spy_rec_done || (spy_stop && !spy_cap_go && (!spy_cap_on_q || spy_rec_end)))) begin
        spy_state_q <= SMP_SPY_STATE_IDLE;
        spy_stop_q  <= 1'b0;
      end

      // Playback
      if (spy_waiting && spy_stop && !spy_rd_go) begin
        spy_state_q <= SMP_SPY_STATE_IDLE;
        spy_stop_q  <= 1'b0;
      end
      if (spy_rd_go) begin
        spy_rd_on_q <= 1'b1;
        spy_state_q <= SMP_SPY_STATE_PLAYING;
      end
      if (spy_rd_end) begin
        spy_rd_on_q <= 1'b0;
        spy_entry_q <= spy_entry_last ? {ENTRY_W{1'b0}} : spy_entry_inc[ENTRY_W-1:0];
        spy_more_q  <= spy_loop_q || !spy_entry_last;
      end
      if (spy_play_end) begin
        spy_state_q <= SMP_SPY_STATE_IDLE;
        spy_stop_q  <= 1'b0;
      end
    end
  end

  // SNAPSHOT STATUS
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_triggered_q <= 1'b0;
      spy_wrapped_q <= 1'b0;
      spy_src_q <= 2'd0;
      spy_trig_entry_q <= {ENTRY_W{1'b0}};
      spy_last_entry_q <= {ENTRY_W{1'b0}};
      spy_post_left_q <= 5'd0;
      spy_cmd_pend_q <= 1'b0;
      spy_cmd_hit_q <= 1'b0;
      spy_prev_admit_q <= {GROUP_LINKS{1'b0}};
    end else begin
      if (spy_arm) begin
        spy_triggered_q <= 1'b0;
        spy_wrapped_q <= 1'b0;
        spy_src_q <= 2'd0;
        spy_cmd_pend_q <= 1'b0;
        spy_cmd_hit_q <= 1'b0;
      end else begin
        if (spy_cycle0) begin
          spy_cmd_hit_q  <= spy_cmd_pend_q;
          spy_cmd_pend_q <= spy_trig_wr;
        end else if (spy_trig_wr) begin
          spy_cmd_pend_q <= 1'b1;
        end

        // The command wins over BCID and BCID over error when they meet.
        if (spy_trig_now) begin
          spy_triggered_q  <= 1'b1;
          spy_trig_entry_q <= spy_entry_q;
          spy_post_left_q  <= spy_post_q;
          if (spy_cmd_hit_q) spy_src_q <= SMP_SPY_SRC_CMD;
          else if (spy_hit_bcid) spy_src_q <= SMP_SPY_SRC_BCID;
          else spy_src_q <= SMP_SPY_SRC_ERR;
        end

        if (spy_rec_end) begin
          spy_last_entry_q <= spy_entry_q;
          if (&spy_entry_q) spy_wrapped_q <= 1'b1;
          if (spy_triggered_q && (spy_post_left_q != 5'd0))
            spy_post_left_q <= spy_post_left_q - 5'd1;
        end
      end

      if (spy_cycle10) spy_prev_admit_q <= spy_grp_admit;
    end
  end

  // PLAYBACK REGISTERS
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_next_r <= {NGROUPS{1'b0}};
      spy_play_r <= {NGROUPS{1'b0}};
      spy_played_r <= 1'b0;
      spy_next_last_q <= 1'b0;
      spy_play_last_q <= 1'b0;
      spy_valid_r <= {GROUP_LINKS{1'b0}};
      spy_next_valid_r <= {GROUP_LINKS{1'b0}};
    end else begin
      if (spy_rd_on_q && spy_cycle2) spy_next_valid_r <= spy_flags_rdata[GROUP_LINKS-1:0];
      if (spy_cycle9) begin
        spy_next_r <= (spy_rd_on_q && !spy_stop) ? spy_sel_q : {NGROUPS{1'b0}};
        spy_next_last_q <= spy_rd_on_q && !spy_stop && spy_entry_last && !spy_loop_q;
      end
      if (spy_cycle10) begin
        spy_play_r <= spy_next_r;
        spy_played_r <= |spy_next_r;
        spy_play_last_q <= spy_next_last_q;
        spy_valid_r <= spy_next_valid_r;
      end
    end
  end

  always @(posedge clk_sys) begin
    if (spy_cycle10 && (|spy_next_r)) spy_pat_r <= spy_shift_q;
  end

  // DONE
  wire spy_done_set = (spy_recording && spy_rec_done) || spy_play_done;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      spy_done_q <= 1'b0;
    end else begin
      spy_done_q <= (spy_done_q && !spy_clr_done) || spy_done_set;
    end
  end

  // READ DATA
  reg [31:0] spy_reg_rdata;
  reg [31:0] spy_win_rdata;

  always @(*) begin
    case (rbus_addr)
      REG_CFG: spy_reg_rdata = spy_cfg_word;
      REG_BCID: spy_reg_rdata = {20'd0, spy_bcid_q};
      REG_LEN: spy_reg_rdata = {26'd0, spy_len_q};
      REG_STATUS:
      spy_reg_rdata = {
        6'd0,
        spy_src_q,
        3'd0,
        spy_last_entry_q,
        3'd0,
        spy_trig_entry_q,
        4'd0,
        spy_wrapped_q,
        spy_triggered_q,
        spy_state_q
      };
      REG_STICKY: spy_reg_rdata = {31'd0, spy_done_q};
      default: spy_reg_rdata = 32'd0;
    endcase

    case (spy_wrd_kind_q)
      KIND_LOW: spy_win_rdata = spy_cand_rdata[31:0];
      KIND_HIGH: spy_win_rdata = spy_cand_rdata[63:32];
      KIND_FLAGS: spy_win_rdata = {{(32 - FLAGS_W) {1'b0}}, spy_flags_rdata};
      default: spy_win_rdata = 32'd0;
    endcase
    if (spy_wrd_refuse_q) spy_win_rdata = 32'd0;
  end

  // The read data of a window read is chosen by its registered second cycle
  // rather than by rbus_spy_win, which arrives late.
  assign rbus_spy_rdata = spy_wrd_pend_q ? spy_win_rdata : spy_reg_rdata;

  // OUTPUTS
  assign spy_irq = spy_done_q;
  assign spy_play_q = spy_play_r;
  assign spy_next_q = spy_next_r;
  assign spy_pat_q = spy_pat_r;
  assign spy_valid_q = spy_valid_r;
  assign spy_next_valid_q = spy_next_valid_r;
  assign spy_played_q = spy_played_r;

endmodule
