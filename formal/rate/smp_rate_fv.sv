// Rate unit with four barrel and four endcap links against a model of its intervals and one counter chosen at start.
module smp_rate_fv #(
    parameter int NUM_BARREL = 4,
    parameter int NUM_ENDCAP = 4,
    parameter int CNT_W = 4,
    parameter int KPS = 6,  // keys per slice of this build
    parameter int REC_W = 22
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic fv_start,
    input logic [3:0] fv_start_phase,
    input logic [11:0] tim_bc,
    input logic [11:0] cfg_bc_load,
    input logic [KPS*REC_W-1:0] dec_slice_rec_q,
    input logic [KPS-1:0] dec_slice_rem_q,
    input logic [44:0] mlt_count_q,
    input logic [1:0] xch_used,
    input logic [9:0] rbus_addr,
    input logic [31:0] rbus_wdata,
    input logic [31:0] rbus_wmask,
    input logic rbus_write,
    input logic rbus_rate_req,
    input logic [6:0] fv_index
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"
  `include "smp_rate.vh"

  localparam int WORDS = SMP_RATE_WORDS;
  localparam int SHADOW_W = 16;
  localparam logic [SHADOW_W-1:0] CNT_MAX = SHADOW_W'((1 << CNT_W) - 1);

  // TIMING
  // Stopped until a free first strobe, then phases 0 to 10 for ever. The
  // bunch counter and BC_LOAD are free in every cycle, so a boundary can
  // fall on any crossing, consecutive ones included.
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

  logic rate_ack;
  logic [31:0] rbus_rate_rdata;
  logic rbus_rate_refuse;
  logic [1:0] rate_irq;

  // RESET AND BUS
  // One reset in the first cycle. A transfer holds its request and fields
  // until the unit acks it.
  logic fv_init_q = 1'b1;
  logic fv_held_q = 1'b0;
  logic [9:0] fv_addr_q;
  logic [31:0] fv_wdata_q;
  logic [31:0] fv_wmask_q;
  logic fv_write_q;

  always_ff @(posedge clk_sys) begin
    fv_init_q <= 1'b0;
    fv_held_q <= rst_sys_n && rbus_rate_req && !rate_ack;
    fv_addr_q <= rbus_addr;
    fv_wdata_q <= rbus_wdata;
    fv_wmask_q <= rbus_wmask;
    fv_write_q <= rbus_write;
  end

  always_comb begin
    assume (rst_sys_n == !fv_init_q);
    if (fv_held_q) begin
      assume (rbus_rate_req);
      assume (rbus_addr == fv_addr_q && rbus_write == fv_write_q);
      assume (rbus_wdata == fv_wdata_q && rbus_wmask == fv_wmask_q);
    end
  end

  // UNIT
  smp_rate #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .CNT_W     (CNT_W)
  ) u_dut (
      .clk_sys         (clk_sys),
      .rst_sys_n       (rst_sys_n),
      .tim_run         (fv_run_q),
      .tim_phase       (fv_phase_q),
      .tim_bc          (tim_bc),
      .cfg_bc_load     (cfg_bc_load),
      .dec_slice_rec_q (dec_slice_rec_q),
      .dec_slice_rem_q (dec_slice_rem_q),
      .mlt_count_q     (mlt_count_q),
      .xch_used        (xch_used),
      .rbus_addr       (rbus_addr),
      .rbus_wdata      (rbus_wdata),
      .rbus_wmask      (rbus_wmask),
      .rbus_write      (rbus_write),
      .rbus_rate_req   (rbus_rate_req),
      .rate_ack        (rate_ack),
      .rbus_rate_rdata (rbus_rate_rdata),
      .rbus_rate_refuse(rbus_rate_refuse),
      .rate_irq        (rate_irq)
  );

  // MODEL
  wire tim_run = fv_run_q;
  wire [3:0] tim_phase = fv_phase_q;
  wire rate_en_q = u_dut.rate_en_q;
  wire rate_hold_q = u_dut.rate_hold_q;
  wire [15:0] rate_orbits_cfg_q = u_dut.rate_orbits_cfg_q;
  wire [6:0] rate_link_cfg_q = u_dut.rate_link_cfg_q;

  `include "dv/checkers/smp_rate_model.svh"

  // The counter followed is free in the first cycle and kept from then on.
  logic [6:0] fv_index_q;

  always_ff @(posedge clk_sys) fv_index_q <= fv_index;

  always_comb begin
    assume (fv_index < 7'(NCNT));
    if (!fv_init_q) assume (fv_index == fv_index_q);
  end

  logic [INC_W-1:0] fv_inc;

  always_comb begin
    fv_inc = '0;
    for (int i = 0; i < NCNT; i++) begin
      if (fv_index == 7'(i)) fv_inc = u_ref.acc_inc[INC_W*i+:INC_W];
    end
  end

  // SHADOW COUNTS
  // The followed counter and XINGS of the interval that each set holds, and
  // their snapshot as published.
  logic [SHADOW_W-1:0] m_shadow_q[2];
  logic [SHADOW_W-1:0] m_xings_q[2];
  logic [SHADOW_W-1:0] m_snap_q;
  logic [SHADOW_W-1:0] m_snap_xings_q;

  function automatic logic [SHADOW_W-1:0] sat(input logic [SHADOW_W-1:0] value);
    return (value > CNT_MAX) ? CNT_MAX : value;
  endfunction

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      m_shadow_q <= '{default: '0};
      m_xings_q <= '{default: '0};
      m_snap_q <= '0;
      m_snap_xings_q <= '0;
    end else begin
      if (m_start || m_end) begin
        m_shadow_q[m_set_next] <= '0;
        m_xings_q[m_set_next]  <= 16'd1;
      end else if (xing0 && m_active_next) begin
        m_xings_q[m_set_next] <= m_xings_q[m_set_next] + 16'd1;
      end else if (!xing0 && m_counted_q) begin
        m_shadow_q[m_count_set_q] <= m_shadow_q[m_count_set_q] + SHADOW_W'(fv_inc);
      end

      if (m_publish) begin
        m_snap_q <= sat(m_shadow_q[!m_set_q]);
        m_snap_xings_q <= sat(m_xings_q[!m_set_q]);
      end
    end
  end

  // READS
  // A counter read returns the snapshot published before its first cycle.
  logic m_check_q;
  logic [SHADOW_W-1:0] m_expect_q;

  wire [9:0] fv_index_addr = A_CNT + 10'(fv_index);

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      m_check_q  <= 1'b0;
      m_expect_q <= '0;
    end else if (issue) begin
      m_check_q  <= (rbus_addr == fv_index_addr) || (rbus_addr >= A_CNT + 10'(NCNT));
      m_expect_q <= (m_snap_valid_q && (rbus_addr == fv_index_addr)) ? m_snap_q : '0;
    end
  end

  // PROPERTIES
  // The unit takes, skips, ends and publishes intervals where the model does.
  a_start :
  assert property (@(posedge clk_sys) !rst_sys_n || u_dut.rate_start == m_start);
  a_end :
  assert property (@(posedge clk_sys) !rst_sys_n || u_dut.rate_end == m_end);
  a_skip :
  assert property (@(posedge clk_sys) !rst_sys_n || u_dut.rate_skip == m_skip);
  a_publish :
  assert property (@(posedge clk_sys) !rst_sys_n || u_dut.rate_publish == m_publish);

  a_ack :
  assert property (@(posedge clk_sys)
      !rst_sys_n || rate_ack == (rbus_rate_req && (!sel_cnt || rbus_write || m_wait_q)));

  // No increment lost or counted twice: a counter read returns the
  // saturated sum of the increments of its interval.
  a_counter :
  assert property (@(posedge clk_sys)
      !rst_sys_n || !cnt_done || !m_check_q || rbus_rate_rdata == 32'(m_expect_q));

  a_xings :
  assert property (@(posedge clk_sys)
      !rst_sys_n || !(reg_read && rbus_addr == A_XINGS) ||
      rbus_rate_rdata == 32'(m_snap_xings_q));

  a_status :
  assert property (@(posedge clk_sys)
      !rst_sys_n || !(reg_read && rbus_addr == A_STATUS) ||
      rbus_rate_rdata == {13'd0, m_pend_q, m_drain_q, m_active_q, m_seq_q});

  a_irq :
  assert property (@(posedge clk_sys) !rst_sys_n || rate_irq == {m_skipped_q, m_ready_q});

  // REACH
  // A read of the followed counter after the first publish, with a held
  // boundary, then a skipped one and a saturated count on the way.
  logic fv_held_end_q;

  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) fv_held_end_q <= 1'b0;
    else if (m_held) fv_held_end_q <= 1'b1;
  end

  c_read :
  cover property (@(posedge clk_sys) rst_sys_n && cnt_done && m_check_q && m_seq_q == 16'd1);
  c_skip_hold_read :
  cover property (@(posedge clk_sys)
      rst_sys_n && cnt_done && m_check_q && m_seq_q == 16'd1 && m_skipped_q && fv_held_end_q &&
      m_expect_q == CNT_MAX);

endmodule
