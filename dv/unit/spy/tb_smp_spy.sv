`timescale 1ps / 1fs
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module tb_smp_spy #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  localparam int NL = SMP_NL;
  localparam int NG = NL / 8;  // link groups
  localparam int BG = NUM_BARREL / 8;  // barrel groups
  localparam int DEPTH = 32;
  localparam int MAX_CYCLES = 600000;
  localparam int ORBIT = 40;  // short orbit, so boundaries come often
  localparam logic [11:0] BC_LOAD = 12'd9;
  localparam string NAME = (NUM_BARREL == 32) ? "spy large" : "spy small";

  // REGISTER ADDRESSES
  localparam logic [15:0] A_CFG = SMP_SPY_CFG;
  localparam logic [15:0] A_BCID = SMP_SPY_BCID;
  localparam logic [15:0] A_LEN = SMP_SPY_LEN;
  localparam logic [15:0] A_CMD = SMP_SPY_CMD;
  localparam logic [15:0] A_STATUS = SMP_SPY_STATUS;
  localparam logic [15:0] A_STICKY = SMP_SPY_STICKY;
  localparam logic [31:0] CMD_ARM = 32'd1 << SMP_SPY_CMD_ARM;
  localparam logic [31:0] CMD_TRIG = 32'd1 << SMP_SPY_CMD_TRIG;
  localparam logic [31:0] CMD_PLAY = 32'd1 << SMP_SPY_CMD_PLAY;
  localparam logic [31:0] CMD_STOP = 32'd1 << SMP_SPY_CMD_STOP;

  localparam logic [1:0] S_IDLE = 2'd0;
  localparam logic [1:0] S_REC = 2'd1;
  localparam logic [1:0] S_WAIT = 2'd2;
  localparam logic [1:0] S_PLAY = 2'd3;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  int cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1136 clk = ~clk;
  end

  // DUT
  logic tim_run = 1'b0;
  logic [3:0] tim_phase = '0;
  logic [11:0] tim_bc = '0;
  logic [32*NUM_BARREL-1:0] lnk_rd_cand_b = '0;
  logic [64*NUM_ENDCAP-1:0] lnk_rd_cand_e = '0;
  logic [NL-1:0] lnk_frame_good = '0;
  logic [NL-1:0] dec_admit_q = '0;
  logic [9:0] rbus_addr = '0;
  logic [31:0] rbus_wdata = '0;
  logic [31:0] rbus_wmask = '0;
  logic rbus_write = 1'b0;
  logic rbus_spy_req = 1'b0;
  logic rbus_spy_win = 1'b0;
  wire spy_ack;
  wire [31:0] rbus_spy_rdata;
  wire rbus_spy_refuse;
  wire spy_irq;
  wire [NG-1:0] spy_play_q;
  wire [NG-1:0] spy_next_q;
  wire [511:0] spy_pat_q;
  wire [7:0] spy_valid_q;
  wire [7:0] spy_next_valid_q;
  wire spy_played_q;

  smp_spy #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_dut (
      .clk_sys         (clk),
      .rst_sys_n       (rst_n),
      .tim_run         (tim_run),
      .tim_phase       (tim_phase),
      .tim_bc          (tim_bc),
      .cfg_bc_load     (BC_LOAD),
      .lnk_rd_cand_b   (lnk_rd_cand_b),
      .lnk_rd_cand_e   (lnk_rd_cand_e),
      .lnk_frame_good  (lnk_frame_good),
      .dec_admit_q     (dec_admit_q),
      .rbus_addr       (rbus_addr),
      .rbus_wdata      (rbus_wdata),
      .rbus_wmask      (rbus_wmask),
      .rbus_write      (rbus_write),
      .rbus_spy_req    (rbus_spy_req),
      .rbus_spy_win    (rbus_spy_win),
      .spy_ack         (spy_ack),
      .rbus_spy_rdata  (rbus_spy_rdata),
      .rbus_spy_refuse (rbus_spy_refuse),
      .spy_irq         (spy_irq),
      .spy_play_q      (spy_play_q),
      .spy_next_q      (spy_next_q),
      .spy_pat_q       (spy_pat_q),
      .spy_valid_q     (spy_valid_q),
      .spy_next_valid_q(spy_next_valid_q),
      .spy_played_q    (spy_played_q)
  );

  bind smp_spy smp_spy_chk #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP)
  ) u_spy_chk (.*);

  // FAILURE
  int errors = 0;

  function automatic void error(input string what);
    errors++;
    if (errors <= 20) $display("%s: cycle %0d: %s", NAME, cycle, what);
  endfunction

  // COVER POINTS
  int cov_trig[1:3];
  int cov_post0 = 0;
  int cov_post31 = 0;
  int cov_wrapped = 0;
  int cov_rearm_done = 0;
  int cov_rearm_stop = 0;
  int cov_stop_rec = 0;
  int cov_stop_wait = 0;
  int cov_stop_play = 0;
  int cov_single_done = 0;
  int cov_loop_wrap = 0;
  int cov_start_boundary = 0;
  int cov_start_bcid = 0;
  int cov_refused_win_read = 0;
  int cov_refused_win_write = 0;
  int cov_refused_reg = 0;
  int cov_reset[4];
  int cov_access_after_reset = 0;
  int cov_groups_rec[NG];
  int cov_groups_play[NG];
  int reads_checked = 0;
  int pattern_cycles = 0;

  // LINK TRAFFIC
  // New slot words and admission at every crossing start, the frame check of
  // the crossing at the end of its cycle 0. Bad frames and admission drops
  // come only when a test asks for them, so the error trigger fires where the
  // test expects it.
  int permille_bad = 0;
  int permille_drop = 0;
  // A test asks for one link error in the next crossing by a new request
  // number, and the driver takes it once.
  int err_request = 0;
  int err_taken = 0;
  bit err_drop = 1'b0;  // not admitted, else a bad frame
  int err_link = 0;
  logic [NL-1:0] xing_good = '1;  // frame check of the crossing in progress
  int run_delay = 20;

  function automatic logic [NL-1:0] random_links(input int permille);
    logic [NL-1:0] links = '0;
    for (int l = 0; l < NL; l++) links[l] = $urandom_range(999) < permille;
    return links;
  endfunction

  logic [NL-1:0] forced;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_run <= 1'b0;
      tim_phase <= 4'd0;
      tim_bc <= 12'd0;
      lnk_frame_good <= '0;
      dec_admit_q <= '0;
      run_delay <= 5 + $urandom_range(25);
    end else if (!tim_run) begin
      if (run_delay > 0) begin
        run_delay <= run_delay - 1;
      end else begin
        // The first crossing may start in any cycle, as after a BCR with a phase offset.
        tim_run <= 1'b1;
        tim_phase <= 4'($urandom_range(10));
        tim_bc <= BC_LOAD;
      end
    end else begin
      if (tim_phase == 4'd10) begin
        tim_phase <= 4'd0;
        tim_bc <= (int'(tim_bc) + 1 >= ORBIT) ? 12'd0 : tim_bc + 12'd1;
        for (int l = 0; l < NUM_BARREL; l++) lnk_rd_cand_b[32*l+:32] <= $urandom;
        for (int l = 0; l < NUM_ENDCAP; l++) lnk_rd_cand_e[64*l+:64] <= {$urandom, $urandom};
        forced = '0;
        if (err_request != err_taken) forced[err_link] = 1'b1;
        err_taken <= err_request;
        dec_admit_q <= ~(random_links(permille_drop) | (err_drop ? forced : '0));
        xing_good <= ~(random_links(permille_bad) | (err_drop ? '0 : forced));
      end else begin
        tim_phase <= tim_phase + 4'd1;
      end
      if (tim_phase == 4'd0) lnk_frame_good <= xing_good;
    end
  end

  // REFERENCE MODEL
  // Written from the interface rules: a write is applied at the edge that
  // ends its ack cycle, and a decision taken in a cycle sees the state before
  // that edge. The memory is tracked with a known flag per word, because its
  // content after power-up is undefined.
  logic [63:0] m_cand[256];
  bit m_cand_known[256];
  logic [27:0] m_flags[32];
  bit m_flags_known[32];

  logic [1:0] m_state;
  logic [3:0] m_group;
  bit m_trig_bcid, m_trig_err, m_start_bcid, m_loop;
  logic [4:0] m_post;
  logic [11:0] m_bcid;
  logic [5:0] m_len;
  bit m_done;
  int m_rec_end;  // how the last recording ended: 0 none, 1 done, 2 stopped
  logic [63:0] m_stage;
  bit m_stop;
  // snapshot
  int m_entry;
  bit m_cap;  // a crossing is being written
  bit m_triggered, m_wrapped;
  logic [1:0] m_src;
  int m_trig_entry, m_last_entry;
  int m_post_left;
  bit m_cmd_pend, m_cmd_hit;
  logic [7:0] m_prev_admit;
  logic [511:0] m_cap_words;
  logic [27:0] m_cap_flags;
  // playback
  bit m_reading, m_more;
  int m_rd_entry;
  bit m_next, m_next_last;
  int m_next_entry;
  bit m_cur, m_cur_last;
  int m_cur_entry;
  logic [511:0] m_next_pat, m_cur_pat;
  logic [7:0] m_next_valid, m_cur_valid;
  // window read in progress
  bit m_rd_second;
  bit m_rd_refused;
  bit m_rd_known;
  logic [31:0] m_rd_value;

  function automatic void model_reset();
    m_state = S_IDLE;
    m_group = 4'd0;
    m_trig_bcid = 1'b0;
    m_trig_err = 1'b0;
    m_start_bcid = 1'b0;
    m_loop = 1'b0;
    m_post = 5'd0;
    m_bcid = 12'd0;
    m_len = 6'd32;
    m_done = 1'b0;
    m_rec_end = 0;
    m_stage = 64'd0;
    m_stop = 1'b0;
    m_entry = 0;
    m_cap = 1'b0;
    m_triggered = 1'b0;
    m_wrapped = 1'b0;
    m_src = 2'd0;
    m_trig_entry = 0;
    m_last_entry = 0;
    m_post_left = 0;
    m_cmd_pend = 1'b0;
    m_cmd_hit = 1'b0;
    m_prev_admit = 8'd0;
    m_reading = 1'b0;
    m_more = 1'b0;
    m_rd_entry = 0;
    m_next = 1'b0;
    m_next_last = 1'b0;
    m_cur = 1'b0;
    m_cur_last = 1'b0;
    m_next_valid = 8'd0;
    m_cur_valid = 8'd0;
    m_rd_second = 1'b0;
  endfunction

  function automatic logic [511:0] group_words(input int g);
    logic [511:0] words = '0;
    for (int i = 0; i < 8; i++) begin
      int l = 8 * g + i;
      if (l < NUM_BARREL) words[64*i+:64] = {32'd0, lnk_rd_cand_b[32*l+:32]};
      else words[64*i+:64] = lnk_rd_cand_e[64*(l-NUM_BARREL)+:64];
    end
    return words;
  endfunction

  function automatic logic [31:0] status_word();
    return {6'd0, m_src, 3'd0, 5'(m_last_entry), 3'd0, 5'(m_trig_entry), 4'd0, m_wrapped,
            m_triggered, m_state};
  endfunction

  function automatic logic [31:0] cfg_word();
    return {11'd0, m_post, 2'd0, m_loop, m_start_bcid, 2'd0, m_trig_err, m_trig_bcid, 4'd0,
            m_group};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Refusal of a write to a register, from the state before the edge
  function automatic bit reg_refused(input logic [9:0] word, input logic [31:0] data,
                                     input logic [31:0] mask);
    logic [31:0] cfg = merge(cfg_word(), data, mask);
    logic [31:0] len = merge({26'd0, m_len}, data, mask);
    logic [3:0] cmd = data[3:0] & mask[3:0];
    bit busy = m_state != S_IDLE;
    case (word)
      SMP_SPY_CFG[11:2]: return busy || (int'(cfg[3:0]) >= NG);
      SMP_SPY_BCID[11:2]: return busy;
      SMP_SPY_LEN[11:2]: return busy || (len[5:0] == 6'd0) || (len[5:0] > 6'd32);
      SMP_SPY_CMD[11:2]: return ((cmd[0] || cmd[2]) && busy) || (cmd[0] && cmd[2]);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] reg_value(input logic [9:0] word);
    case (word)
      SMP_SPY_CFG[11:2]: return cfg_word();
      SMP_SPY_BCID[11:2]: return {20'd0, m_bcid};
      SMP_SPY_LEN[11:2]: return {26'd0, m_len};
      SMP_SPY_STATUS[11:2]: return status_word();
      SMP_SPY_STICKY[11:2]: return {31'd0, m_done};
      default: return 32'd0;
    endcase
  endfunction

  // Register write, applied after the crossing events of the same edge
  function automatic void apply_reg_write(input logic [9:0] word, input logic [31:0] data,
                                          input logic [31:0] mask);
    logic [31:0] cfg = merge(cfg_word(), data, mask);
    logic [3:0] cmd = data[3:0] & mask[3:0];
    case (word)
      SMP_SPY_CFG[11:2]: begin
        m_group = cfg[3:0];
        m_trig_bcid = cfg[8];
        m_trig_err = cfg[9];
        m_start_bcid = cfg[12];
        m_loop = cfg[13];
        m_post = cfg[20:16];
      end
      SMP_SPY_BCID[11:2]: m_bcid = 12'(merge({20'd0, m_bcid}, data, mask));
      SMP_SPY_LEN[11:2]: m_len = 6'(merge({26'd0, m_len}, data, mask));
      SMP_SPY_STICKY[11:2]: if (data[0] && mask[0]) m_done = 1'b0;
      SMP_SPY_CMD[11:2]: begin
        // TRIG and STOP see the mode before the write
        if (cmd[1] && (m_state == S_REC) && !m_triggered) m_cmd_pend = 1'b1;
        if (cmd[3]) begin
          if (m_state == S_REC) begin
            if (m_cap) m_stop = 1'b1;
            else m_state = S_IDLE;
            m_rec_end = 2;
            cov_stop_rec++;
          end else if (m_state == S_WAIT) begin
            m_state = S_IDLE;
            cov_stop_wait++;
          end else if (m_state == S_PLAY) begin
            m_stop = 1'b1;
            cov_stop_play++;
          end
        end
        if (cmd[0]) begin
          if (m_rec_end == 1) cov_rearm_done++;
          if (m_rec_end == 2) cov_rearm_stop++;
          m_state = S_REC;
          m_entry = 0;
          m_triggered = 1'b0;
          m_wrapped = 1'b0;
          m_src = 2'd0;
          m_cmd_pend = 1'b0;
          m_cmd_hit = 1'b0;
          m_stop = 1'b0;
          cov_groups_rec[int'(m_group)]++;
        end
        if (cmd[2]) begin
          m_state = S_WAIT;
          m_rd_entry = 0;
          m_more = 1'b1;
          m_stop = 1'b0;
          cov_groups_play[int'(m_group)]++;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void apply_win_write(input logic [9:0] word, input logic [31:0] data,
                                          input logic [31:0] mask);
    int e = int'(word[9:5]);
    int w = int'(word[4:0]);
    if (w < 16 && !word[0]) begin
      m_stage[31:0] = merge(m_stage[31:0], data, mask);
    end else if (w < 16) begin
      m_stage[63:32] = merge(m_stage[63:32], data, mask);
      m_cand[8*e+w/2] = m_stage;
      m_cand_known[8*e+w/2] = 1'b1;
    end else if (w == 16) begin
      m_stage[31:0] = merge(m_stage[31:0], data, mask);
      m_flags[e] = m_stage[27:0];
      m_flags_known[e] = 1'b1;
    end
  endfunction

  function automatic void win_read_start(input logic [9:0] word);
    int e = int'(word[9:5]);
    int w = int'(word[4:0]);
    m_rd_refused = m_state != S_IDLE;
    m_rd_known = 1'b1;
    m_rd_value = 32'd0;
    if (m_rd_refused) return;
    if (w < 16) begin
      m_rd_known = m_cand_known[8*e+w/2];
      m_rd_value = word[0] ? m_cand[8*e+w/2][63:32] : m_cand[8*e+w/2][31:0];
    end else if (w == 16) begin
      m_rd_known = m_flags_known[e];
      m_rd_value = {4'd0, m_flags[e]};
    end
  endfunction

  function automatic logic [7:0] sel8(input logic [NL-1:0] bits, input int g);
    return bits[8*g+:8];
  endfunction

  // Crossing events of the cycle that ends at this edge
  function automatic void crossing_events(input bit stop_now);
    int g = int'(m_group);
    if (!tim_run) return;
    case (tim_phase)
      4'd0: begin
        m_cmd_hit = m_cmd_pend;
        m_cmd_pend = 1'b0;
        if (m_state == S_REC && !m_stop) begin
          m_cap = 1'b1;
          m_cap_words = group_words(g);
        end
        if (!m_stop && ((m_state == S_WAIT && (m_start_bcid ? tim_bc == m_bcid : tim_bc == BC_LOAD))
                        || (m_state == S_PLAY && m_more))) begin
          if (m_state == S_WAIT) begin
            if (m_start_bcid) cov_start_bcid++;
            else cov_start_boundary++;
          end
          m_state = S_PLAY;
          m_reading = 1'b1;
        end
      end
      4'd1: begin
        if (m_cap) begin
          logic [7:0] admit = sel8(dec_admit_q, g);
          logic [7:0] good = sel8(lnk_frame_good, g);
          bit hit_bcid = m_trig_bcid && (tim_bc == m_bcid);
          bit hit_err = m_trig_err && (|((admit & ~good) | (m_prev_admit & ~admit)));
          m_cap_flags = {tim_bc, admit, good};
          if (!m_triggered && (m_cmd_hit || hit_bcid || hit_err)) begin
            m_triggered = 1'b1;
            m_trig_entry = m_entry;
            m_post_left = int'(m_post);
            m_src = m_cmd_hit ? 2'd1 : hit_bcid ? 2'd2 : 2'd3;
            cov_trig[m_src]++;
            if (m_post == 5'd0) cov_post0++;
            if (m_post == 5'd31) cov_post31++;
          end
        end
      end
      4'd8: begin
        if (m_cap) begin
          for (int i = 0; i < 8; i++) begin
            m_cand[8*m_entry+i] = m_cap_words[64*i+:64];
            m_cand_known[8*m_entry+i] = 1'b1;
          end
          m_flags[m_entry] = m_cap_flags;
          m_flags_known[m_entry] = 1'b1;
          m_cap = 1'b0;
          m_last_entry = m_entry;
          if (m_entry == DEPTH - 1) m_wrapped = 1'b1;
          m_entry = (m_entry + 1) % DEPTH;
          if (m_triggered) begin
            if (m_post_left == 0) begin
              m_state = S_IDLE;
              m_done = 1'b1;
              m_stop = 1'b0;
              m_rec_end = 1;
              if (m_wrapped) cov_wrapped++;
            end else begin
              m_post_left--;
            end
          end
          if (m_stop) begin
            m_state = S_IDLE;
            m_stop = 1'b0;
          end
        end
      end
      4'd9: begin
        m_next = m_reading && !m_stop && !stop_now;
        m_next_last = m_next && (m_rd_entry + 1 == int'(m_len)) && !m_loop;
        if (m_reading) begin
          m_next_entry = m_rd_entry;
          for (int i = 0; i < 8; i++) begin
            if (!m_cand_known[8*m_rd_entry+i]) error($sformatf("test plays unknown entry %0d", m_rd_entry));
            m_next_pat[64*i+:64] = m_cand[8*m_rd_entry+i];
          end
          m_next_valid = m_flags[m_rd_entry][7:0];
          if (m_rd_entry + 1 == int'(m_len)) begin
            m_rd_entry = 0;
            m_more = m_loop;
            if (m_loop && m_next) cov_loop_wrap++;
          end else begin
            m_rd_entry++;
          end
          m_reading = 1'b0;
        end
      end
      4'd10: begin
        m_prev_admit = sel8(dec_admit_q, g);
        if (m_cur_last) begin
          m_done = 1'b1;
          cov_single_done++;
        end
        m_cur = m_next;
        m_cur_last = m_next_last;
        m_cur_entry = m_next_entry;
        m_cur_pat = m_next_pat;
        m_cur_valid = m_next_valid;
        if (m_state == S_PLAY && !m_next) begin
          m_state = S_IDLE;
          m_stop = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

  // OUTPUT CHECKS, every cycle before the edge
  function automatic void check_outputs();
    logic [NG-1:0] onehot = NG'(1) << m_group;
    if (spy_irq !== m_done) error($sformatf("spy_irq %b, expected %b", spy_irq, m_done));
    if (spy_play_q !== (m_cur ? onehot : '0))
      error($sformatf("spy_play_q %b, expected %b", spy_play_q, m_cur ? onehot : '0));
    if (spy_played_q !== m_cur) error($sformatf("spy_played_q %b, expected %b", spy_played_q, m_cur));
    if (m_cur) begin
      pattern_cycles++;
      for (int i = 0; i < 8; i++) begin
        int width = (int'(m_group) < BG) ? 32 : 64;
        logic [63:0] mask = (width == 32) ? 64'h0000_0000_ffff_ffff : '1;
        if ((spy_pat_q[64*i+:64] & mask) !== (m_cur_pat[64*i+:64] & mask))
          error($sformatf("pattern word %0d of entry %0d is %h, expected %h", i, m_cur_entry,
                          spy_pat_q[64*i+:64], m_cur_pat[64*i+:64]));
      end
      if (spy_valid_q !== m_cur_valid)
        error($sformatf("spy_valid_q %h, expected %h", spy_valid_q, m_cur_valid));
    end
    if (tim_run && tim_phase == 4'd10) begin
      if (spy_next_q !== (m_next ? onehot : '0))
        error($sformatf("spy_next_q %b in cycle 10, expected %b", spy_next_q, m_next ? onehot : '0));
      if (m_next && spy_next_valid_q !== m_next_valid)
        error($sformatf("spy_next_valid_q %h, expected %h", spy_next_valid_q, m_next_valid));
    end
  endfunction

  // MODEL STEP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      automatic bit applied = 1'b0;
      automatic bit stop_now;
      automatic bit done_before = m_done;
      automatic logic [31:0] cmd = rbus_wdata & rbus_wmask;
      check_outputs();

      // Bus: ack and refusal of this cycle, from the state before the edge
      if (rbus_spy_req) begin
        automatic bit exp_ack = !rbus_spy_win || rbus_write || m_rd_second;
        if (spy_ack !== exp_ack) error($sformatf("ack %b, expected %b", spy_ack, exp_ack));
        if (exp_ack) begin
          automatic bit exp_refuse;
          if (rbus_spy_win) exp_refuse = rbus_write ? (m_state != S_IDLE) : m_rd_refused;
          else exp_refuse = rbus_write && reg_refused(rbus_addr, rbus_wdata, rbus_wmask);
          if (rbus_spy_refuse !== exp_refuse)
            error($sformatf("refuse %b at %s %s word %h, expected %b", rbus_spy_refuse,
                            rbus_write ? "write" : "read", rbus_spy_win ? "window" : "register",
                            rbus_addr, exp_refuse));
          if (exp_refuse) begin
            if (rbus_spy_win && rbus_write) cov_refused_win_write++;
            else if (rbus_spy_win) cov_refused_win_read++;
            else cov_refused_reg++;
          end
          if (!rbus_write) begin
            automatic logic [31:0] exp_data = rbus_spy_win ? m_rd_value : reg_value(rbus_addr);
            automatic bit known = !rbus_spy_win || m_rd_known;
            if (known && rbus_spy_rdata !== exp_data)
              error($sformatf("read of %s word %h gave %h, expected %h",
                              rbus_spy_win ? "window" : "register", rbus_addr, rbus_spy_rdata,
                              exp_data));
            if (known) reads_checked++;
          end
          applied = rbus_write && !exp_refuse;
        end
        if (rbus_spy_win && !rbus_write && !m_rd_second) win_read_start(rbus_addr);
        m_rd_second = rbus_spy_win && !rbus_write && !m_rd_second;
      end else begin
        m_rd_second = 1'b0;
      end

      stop_now = applied && !rbus_spy_win && (rbus_addr == SMP_SPY_CMD[11:2]) && cmd[3] &&
          (m_state != S_IDLE);
      crossing_events(stop_now);

      // A W1C and a DONE event of the same edge leave DONE set.
      if (applied) begin
        automatic bit done_event = m_done && !done_before;
        if (rbus_spy_win) apply_win_write(rbus_addr, rbus_wdata, rbus_wmask);
        else apply_reg_write(rbus_addr, rbus_wdata, rbus_wmask);
        if (done_event) m_done = 1'b1;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("FAIL: %s watchdog at cycle %0d", NAME, cycle);
      $fatal(1);
    end
  end

  // BUS FUNCTIONAL MODEL
  // One setup cycle, access cycles with the request up to the ack, and the
  // completion cycle of the register file.
  logic [31:0] bus_rdata;
  bit bus_refused;
  bit bus_start_now = 1'b0;  // the access cycle starts at the next edge without setup

  task automatic bus(input logic [15:0] address, input bit write, input logic [31:0] data,
                     input logic [3:0] strobe);
    if (!bus_start_now) @(posedge clk);
    rbus_addr <= address[11:2];
    rbus_spy_win <= address[15];
    rbus_write <= write;
    rbus_wdata <= data;
    rbus_wmask <= {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    if (!bus_start_now) @(posedge clk);
    bus_start_now = 1'b0;
    rbus_spy_req <= 1'b1;
    forever begin
      @(negedge clk);
      if (spy_ack) break;
    end
    bus_rdata = rbus_spy_rdata;
    bus_refused = rbus_spy_refuse;
    @(posedge clk);
    rbus_spy_req <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] address, input logic [31:0] data);
    bus(address, 1'b1, data, 4'hf);
  endtask

  task automatic rd(input logic [15:0] address);
    bus(address, 1'b0, 32'd0, 4'h0);
  endtask

  task automatic wait_xings(input int n);
    repeat (11 * n) @(posedge clk);
  endtask

  task automatic wait_phase(input int phase);
    do @(posedge clk); while (!(tim_run && tim_phase == 4'(phase)));
  endtask

  // Polls SPY_STATUS until the mode has ended
  task automatic wait_idle(input int max_xings);
    int polls = 0;
    forever begin
      rd(A_STATUS);
      if (bus_rdata[1:0] == S_IDLE) break;
      polls++;
      if (polls > max_xings) begin
        error("mode did not end");
        break;
      end
      wait_xings(1);
    end
  endtask

  function automatic logic [15:0] cand_addr(input int e, input int i, input bit high);
    return 16'(int'(SMP_SPY_MEM_BASE) + int'(SMP_SPY_MEM_ENTRY_STRIDE) * e + 8 * i + (high ? 4 : 0));
  endfunction

  function automatic logic [15:0] flags_addr(input int e);
    return 16'(int'(SMP_SPY_MEM_BASE) + int'(SMP_SPY_MEM_ENTRY_STRIDE) * e + int'(SMP_SPY_MEM_FLAGS_OFFSET));
  endfunction

  task automatic config_spy(input int group, input bit trig_bcid, input bit trig_err,
                            input bit start_bcid, input bit loop, input int post);
    wr(A_CFG, {11'd0, 5'(post), 2'd0, loop, start_bcid, 2'd0, trig_err, trig_bcid, 4'd0,
               4'(group)});
  endtask

  // Reads every word of every entry; the model checks the known ones.
  task automatic read_memory();
    for (int e = 0; e < DEPTH; e++) begin
      for (int i = 0; i < 8; i++) begin
        rd(cand_addr(e, i, 1'b0));
        rd(cand_addr(e, i, 1'b1));
      end
      rd(flags_addr(e));
    end
  endtask

  task automatic write_entry(input int e, input bit barrel, input logic [7:0] valid);
    for (int i = 0; i < 8; i++) begin
      logic [31:0] high = barrel ? 32'd0 : $urandom;
      wr(cand_addr(e, i, 1'b0), $urandom);
      wr(cand_addr(e, i, 1'b1), high);
    end
    wr(flags_addr(e), {$urandom} & 32'h0fff_ff00 | {24'd0, valid});
  endtask

  // TESTS
  task automatic test_window();
    logic [3:0] strobe;
    // Every entry written, the staging merged by byte strobes
    for (int e = 0; e < DEPTH; e++) write_entry(e, 1'b0, 8'($urandom));
    for (int k = 0; k < 40; k++) begin
      int e = $urandom_range(DEPTH - 1);
      int i = $urandom_range(7);
      strobe = 4'($urandom);
      bus(cand_addr(e, i, 1'b0), 1'b1, $urandom, strobe);
      strobe = 4'($urandom);
      bus(cand_addr(e, i, 1'b1), 1'b1, $urandom, strobe);
      strobe = 4'($urandom);
      bus(flags_addr(e), 1'b1, $urandom, strobe);
    end
    // Unused window words read 0 and ignore writes
    for (int k = 0; k < 8; k++) begin
      logic [15:0] unused = 16'(int'(SMP_SPY_MEM_BASE) + int'(SMP_SPY_MEM_ENTRY_STRIDE) * $urandom_range(31) + 68 +
                               4 * $urandom_range(14));
      wr(unused, $urandom);
      rd(unused);
    end
    read_memory();
  endtask

  task automatic test_registers();
    rd(A_CFG);
    rd(A_BCID);
    rd(A_LEN);
    rd(A_CMD);
    rd(A_STATUS);
    rd(A_STICKY);
    config_spy(NG, 1'b0, 1'b0, 1'b0, 1'b0, 0);  // refused, group out of range
    config_spy(15, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    wr(A_LEN, 32'd0);  // refused
    wr(A_LEN, 32'd33);
    wr(A_LEN, 32'd32);
    wr(A_LEN, 32'd1);
    wr(A_BCID, 32'hffff_f123);
    bus(A_CFG, 1'b1, 32'hffff_ffff, 4'b0100);  // POST only
    wr(A_CMD, CMD_ARM | CMD_PLAY);  // refused
    wr(A_CMD, CMD_TRIG);  // ignored in idle
    wr(A_CMD, CMD_STOP);
    rd(A_CFG);
    rd(A_BCID);
    rd(A_LEN);
    rd(A_STATUS);
  endtask

  // One recording of group g. The trigger is the command, the BCID or a
  // link error, after `lead` crossings.
  task automatic snapshot(input int g, input int source, input int post, input int lead);
    config_spy(g, source == 2, source == 3, 1'b0, 1'b0, post);
    wr(A_CMD, CMD_ARM);
    // Refused while recording
    rd(cand_addr(0, 0, 1'b0));
    wr(cand_addr(0, 0, 1'b1), 32'h0);
    wr(A_CFG, 32'd0);
    wr(A_CMD, CMD_ARM);
    rd(A_STATUS);
    wait_xings(lead);
    case (source)
      1: wr(A_CMD, CMD_TRIG);
      2: begin
        // BCID of a crossing a few crossings ahead; the write is refused while
        // recording, so BCID was set before ARM for this source.
      end
      default: begin
        wait_phase(3);
        err_drop = 1'($urandom_range(1));
        err_link = 8 * g + $urandom_range(7);
        err_request++;
      end
    endcase
    wait_idle(2 * DEPTH + 40);
    rd(A_STATUS);
    rd(A_STICKY);
    wr(A_CMD, CMD_TRIG);  // ignored after the end
    read_memory();
    wr(A_STICKY, 32'd1);
    rd(A_STICKY);
  endtask

  task automatic playback(input int g, input int len, input bit start_bcid, input bit loop,
                          input int xings);
    bit barrel = g < BG;
    for (int e = 0; e < len; e++) write_entry(e, barrel, 8'($urandom));
    config_spy(g, 1'b0, 1'b0, start_bcid, loop, 0);
    wr(A_LEN, 32'(len));
    if (start_bcid) wr(A_BCID, 32'($urandom_range(ORBIT - 1)));
    wr(A_CMD, CMD_PLAY);
    rd(flags_addr(0));  // refused
    wr(A_LEN, 32'd3);
    wr(A_CMD, CMD_PLAY);
    if (loop) begin
      wait_xings(xings);
      // STOP in a random cycle of a played crossing
      repeat ($urandom_range(10)) @(posedge clk);
      wr(A_CMD, CMD_STOP);
    end
    wait_idle(ORBIT + 2 * len + 10);
    rd(A_STICKY);
    wr(A_STICKY, 32'd1);
  endtask

  // Reset in the given mode, with an access in the first cycle after it
  task automatic reset_in(input logic [1:0] mode);
    case (mode)
      S_REC: begin
        config_spy($urandom_range(NG - 1), 1'b0, 1'b0, 1'b0, 1'b0, 5);
        wr(A_CMD, CMD_ARM);
        wait_xings(3);
      end
      S_WAIT: begin
        config_spy($urandom_range(NG - 1), 1'b0, 1'b0, 1'b1, 1'b0, 0);
        wr(A_BCID, 32'd4095);  // never reached in the short orbit
        wr(A_LEN, 32'd4);
        for (int e = 0; e < 4; e++) write_entry(e, 1'b0, 8'($urandom));
        wr(A_CMD, CMD_PLAY);
        wait_xings(2);
      end
      S_PLAY: begin
        for (int e = 0; e < 4; e++) write_entry(e, 1'b0, 8'($urandom));
        config_spy($urandom_range(NG - 1), 1'b0, 1'b0, 1'b0, 1'b1, 0);
        wr(A_LEN, 32'd4);
        wr(A_CMD, CMD_PLAY);
        do begin
          wait_xings(1);
          rd(A_STATUS);
        end while (bus_rdata[1:0] != S_PLAY);
        wait_xings(2);
      end
      default: wait_xings(1);
    endcase
    cov_reset[mode]++;
    repeat ($urandom_range(10)) @(posedge clk);
    #300;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    // Release and the first access cycle start at the same edge.
    rbus_addr <= (mode[0] ? A_STATUS[11:2] : 10'(cand_addr(0, 0, 1'b1) >> 2));
    rbus_spy_win <= !mode[0];
    rbus_write <= mode == S_IDLE || mode == S_WAIT;
    rbus_wdata <= $urandom;
    rbus_wmask <= '1;
    @(posedge clk);
    rst_n <= 1'b1;
    bus_start_now = 1'b1;
    cov_access_after_reset++;
    bus(mode[0] ? A_STATUS : cand_addr(0, 0, 1'b1), mode == S_IDLE || mode == S_WAIT, rbus_wdata,
        4'hf);
    rd(A_STATUS);
    rd(A_CFG);
    rd(A_LEN);
    rd(A_STICKY);
    rd(cand_addr(0, 0, 1'b1));
  endtask

  task automatic finish();
    $display("%s: %0d bus reads checked, %0d played cycles checked", NAME, reads_checked,
             pattern_cycles);
    $display("cover: spy_trig_cmd %0d", cov_trig[1]);
    $display("cover: spy_trig_bcid %0d", cov_trig[2]);
    $display("cover: spy_trig_err %0d", cov_trig[3]);
    $display("cover: spy_post_0 %0d", cov_post0);
    $display("cover: spy_post_31 %0d", cov_post31);
    $display("cover: spy_wrapped_done %0d", cov_wrapped);
    $display("cover: spy_rearm_after_done %0d", cov_rearm_done);
    $display("cover: spy_rearm_after_stop %0d", cov_rearm_stop);
    $display("cover: spy_stop_rec %0d", cov_stop_rec);
    $display("cover: spy_stop_wait %0d", cov_stop_wait);
    $display("cover: spy_stop_play %0d", cov_stop_play);
    $display("cover: spy_single_done %0d", cov_single_done);
    $display("cover: spy_loop_wrap %0d", cov_loop_wrap);
    $display("cover: spy_start_boundary %0d", cov_start_boundary);
    $display("cover: spy_start_bcid %0d", cov_start_bcid);
    $display("cover: spy_refused_win_read %0d", cov_refused_win_read);
    $display("cover: spy_refused_win_write %0d", cov_refused_win_write);
    $display("cover: spy_refused_reg %0d", cov_refused_reg);
    $display("cover: spy_reset_idle %0d", cov_reset[S_IDLE]);
    $display("cover: spy_reset_rec %0d", cov_reset[S_REC]);
    $display("cover: spy_reset_wait %0d", cov_reset[S_WAIT]);
    $display("cover: spy_reset_play %0d", cov_reset[S_PLAY]);
    $display("cover: spy_access_after_reset %0d", cov_access_after_reset);
    for (int g = 0; g < NG; g++) begin
      $display("cover: spy_group_%0d_rec %0d", g, cov_groups_rec[g]);
      $display("cover: spy_group_%0d_play %0d", g, cov_groups_play[g]);
    end
    for (int s = 1; s <= 3; s++) if (cov_trig[s] == 0) error($sformatf("trigger source %0d never hit", s));
    if (cov_post0 == 0 || cov_post31 == 0) error("POST 0 or 31 not reached");
    if (cov_wrapped == 0) error("no wrapped recording");
    if (cov_single_done == 0 || cov_loop_wrap == 0) error("no single pass or no loop");
    if (cov_start_boundary == 0 || cov_start_bcid == 0) error("a start condition was not reached");
    if (cov_stop_rec == 0 || cov_stop_wait == 0 || cov_stop_play == 0) error("a STOP case was missed");
    if (cov_rearm_done == 0 || cov_rearm_stop == 0) error("no re-arm after a done or a stopped recording");
    for (int g = 0; g < NG; g++)
      if (cov_groups_rec[g] == 0 || cov_groups_play[g] == 0) error($sformatf("group %0d unused", g));
    if (errors == 0) begin
      $display("PASS: %s", NAME);
      $finish;
    end else begin
      $display("FAIL: %s %0d errors", NAME, errors);
      $fatal(1);
    end
  endtask

  initial begin
    for (int k = 0; k < 256; k++) m_cand_known[k] = 1'b0;
    for (int k = 0; k < 32; k++) m_flags_known[k] = 1'b0;
    for (int s = 1; s <= 3; s++) cov_trig[s] = 0;
    for (int m = 0; m < 4; m++) cov_reset[m] = 0;
    for (int g = 0; g < NG; g++) begin
      cov_groups_rec[g] = 0;
      cov_groups_play[g] = 0;
    end
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A window access before the timing starts, then registers and memory
    test_registers();
    test_window();
    while (!tim_run) @(posedge clk);

    // SNAPSHOT: each source, POST 0 and 31, a wrapped circle, every group
    wr(A_BCID, 32'(BC_LOAD + 3));
    snapshot(0, 2, 0, 1);
    snapshot(NG - 1, 1, 31, 40);
    snapshot(BG, 3, 4, 5);
    snapshot(NG - 1, 3, 0, 36);
    for (int g = 0; g < NG; g++) snapshot(g, 1 + (g % 3), $urandom_range(31), $urandom_range(40));

    // STOP while recording and re-arm
    config_spy(0, 1'b0, 1'b0, 1'b0, 1'b0, 3);
    wr(A_CMD, CMD_ARM);
    wait_xings(6);
    repeat ($urandom_range(10)) @(posedge clk);
    wr(A_CMD, CMD_STOP);
    wait_idle(3);
    read_memory();
    snapshot(0, 1, 2, 3);

    // PLAYBACK: single passes and loops from both starts, every group
    playback(0, 1, 1'b0, 1'b0, 0);
    playback(NG - 1, 32, 1'b1, 1'b0, 0);
    playback(BG, 5, 1'b0, 1'b1, 17);
    playback(0, 3, 1'b1, 1'b1, 9);
    for (int g = 0; g < NG; g++)
      playback(g, $urandom_range(1, 12), 1'($urandom), 1'($urandom), $urandom_range(30));

    // STOP while waiting for the start
    config_spy(1, 1'b0, 1'b0, 1'b1, 1'b0, 0);
    wr(A_BCID, 32'd4000);
    wr(A_CMD, CMD_PLAY);
    wait_xings(2);
    wr(A_CMD, CMD_STOP);
    rd(A_STATUS);

    // STOP in every cycle of a played crossing
    for (int c = 0; c < 11; c++) begin
      for (int e = 0; e < 4; e++) write_entry(e, 1'b0, 8'($urandom));
      config_spy(NG - 1, 1'b0, 1'b0, 1'b0, 1'b1, 0);
      wr(A_LEN, 32'd4);
      wr(A_CMD, CMD_PLAY);
      wait_xings(ORBIT + 3);
      wait_phase(c);
      wr(A_CMD, CMD_STOP);
      wait_idle(4);
    end

    // TRIG and STOP in every cycle of a recorded crossing
    for (int c = 0; c < 22; c++) begin
      automatic bit stop = c >= 11;
      config_spy(c % NG, 1'b0, 1'b0, 1'b0, 1'b0, stop ? 5 : 2);
      wr(A_CMD, CMD_ARM);
      wait_xings(stop ? 3 : 2);
      wait_phase(c % 11);
      wr(A_CMD, stop ? CMD_STOP : CMD_TRIG);
      wait_idle(6);
      rd(A_STATUS);
      read_memory();
      wr(A_STICKY, 32'd1);
    end

    // TRIG in the ARM write is ignored
    config_spy(0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    wr(A_CMD, CMD_ARM | CMD_TRIG);
    wait_xings(3);
    rd(A_STATUS);
    wr(A_CMD, CMD_STOP);
    wait_idle(3);
    rd(A_STICKY);

    // Reset in each mode, with an access in the first cycle after it
    reset_in(S_IDLE);
    reset_in(S_REC);
    reset_in(S_WAIT);
    reset_in(S_PLAY);
    while (!tim_run) @(posedge clk);
    snapshot(NG - 1, 1, 1, 2);
    playback(0, 2, 1'b0, 1'b0, 0);

    wait_xings(2);
    finish();
  end

endmodule
