// INTERVAL MODEL
// The intervals of the specification, with the RATE_CFG fields that the unit
// holds. A drain lasts from the ending boundary to the publish edge WORDS + 1
// cycles later. The includer names the unit's signals as the unit does and
// includes the register map and smp_rate.vh first.
localparam int NCNT = SMP_RATE_NCNT;
localparam int INC_W = 9;  // increment of one counter in smp_rate_acc
localparam int TAKE_W = SMP_RATE_LANES * SMP_RATE_ACC_MAX_W;
localparam logic [9:0] A_CMD = 10'((SMP_RATE_CMD - SMP_RATE_BASE) >> 2);
localparam logic [9:0] A_STATUS = 10'((SMP_RATE_STATUS - SMP_RATE_BASE) >> 2);
localparam logic [9:0] A_XINGS = 10'((SMP_RATE_XINGS - SMP_RATE_BASE) >> 2);
localparam logic [9:0] A_STICKY = 10'((SMP_RATE_STICKY - SMP_RATE_BASE) >> 2);
localparam logic [9:0] A_CNT = 10'((SMP_RATE_CNT_BASE - SMP_RATE_BASE) >> 2);

logic m_active_q;
logic m_set_q;
logic m_pend_q;
logic [15:0] m_orbits_q;
logic [6:0] m_link_q;
logic [16:0] m_orbit_cnt_q;
logic m_drain_q;
logic [7:0] m_age_q;  // cycles since the ending boundary
logic m_counted_q;  // the crossing of this cycle is counted
logic m_count_set_q;
logic m_snap_valid_q;
logic [15:0] m_seq_q;
logic m_ready_q;
logic m_skipped_q;
logic m_wait_q;  // second cycle of a counter read

wire xing0 = tim_run && (tim_phase == 4'd0);
wire boundary = xing0 && (tim_bc == cfg_bc_load);
wire m_taken = boundary && rate_en_q && !m_drain_q;
wire m_skip = boundary && rate_en_q && m_drain_q;
wire m_start = m_taken && !m_active_q;
wire m_drop = xing0 && !rate_en_q && m_active_q;
wire [16:0] m_orbit_next = m_orbit_cnt_q + 17'd1;
wire m_reached = (m_orbits_q != 16'd0) && (m_orbit_next >= {1'b0, m_orbits_q});
wire m_end = m_taken && m_active_q && (m_pend_q || m_reached) && !rate_hold_q;
wire m_held = m_taken && m_active_q && (m_pend_q || m_reached) && rate_hold_q;
wire m_publish = m_drain_q && (m_age_q == 8'(WORDS + 1));
wire m_active_next = m_drop ? 1'b0 : (m_start || m_active_q);
wire m_set_next = m_end ? !m_set_q : m_set_q;

// BUS
wire bus_wr = rbus_rate_req && rbus_write && !rbus_rate_refuse;
wire snap_wr = bus_wr && (rbus_addr == A_CMD) && rbus_wdata[0] && rbus_wmask[0];
wire clr_ready = bus_wr && (rbus_addr == A_STICKY) && rbus_wdata[0] && rbus_wmask[0];
wire clr_skipped = bus_wr && (rbus_addr == A_STICKY) && rbus_wdata[1] && rbus_wmask[1];
wire sel_cnt = rbus_addr >= A_CNT;
wire issue = rbus_rate_req && !rbus_write && sel_cnt && !m_wait_q;
wire reg_read = rbus_rate_req && !rbus_write && !sel_cnt;
wire cnt_done = rbus_rate_req && !rbus_write && sel_cnt && m_wait_q;

always_ff @(posedge clk_sys or negedge rst_sys_n) begin
  if (!rst_sys_n) begin
    m_active_q <= 1'b0;
    m_set_q <= 1'b0;
    m_pend_q <= 1'b0;
    m_orbits_q <= 16'd0;
    m_link_q <= 7'd0;
    m_orbit_cnt_q <= 17'd0;
    m_drain_q <= 1'b0;
    m_age_q <= 8'd0;
    m_counted_q <= 1'b0;
    m_count_set_q <= 1'b0;
    m_snap_valid_q <= 1'b0;
    m_seq_q <= 16'd0;
    m_ready_q <= 1'b0;
    m_skipped_q <= 1'b0;
    m_wait_q <= 1'b0;
  end else begin
    m_active_q <= m_active_next;
    m_set_q <= m_set_next;

    if (snap_wr && rate_en_q) m_pend_q <= 1'b1;
    else if (m_end || (xing0 && !rate_en_q)) m_pend_q <= 1'b0;

    if (m_start || m_end) begin
      m_orbits_q <= rate_orbits_cfg_q;
      m_link_q <= rate_link_cfg_q;
      m_orbit_cnt_q <= 17'd0;
    end else if (m_taken) begin
      m_orbit_cnt_q <= m_orbit_next;
    end

    if (m_end) begin
      m_drain_q <= 1'b1;
      m_age_q   <= 8'd1;
    end else if (m_publish) begin
      m_drain_q <= 1'b0;
    end else if (m_drain_q) begin
      m_age_q <= m_age_q + 8'd1;
    end

    if (xing0) begin
      m_counted_q   <= m_active_next;
      m_count_set_q <= m_set_next;
    end

    if (m_publish) begin
      m_snap_valid_q <= 1'b1;
      m_seq_q <= m_seq_q + 16'd1;
    end
    m_ready_q <= (m_ready_q && !clr_ready) || m_publish;
    m_skipped_q <= (m_skipped_q && !clr_skipped) || m_skip;
    m_wait_q <= issue;
  end
end

// INCREMENTS
// A second copy of the increment logic counts every crossing and is never
// taken, so its increments do not depend on the interval control of the
// unit. Only its increment vector is used.
logic [TAKE_W-1:0] m_ref_take_q;

smp_rate_acc #(
    .NUM_BARREL(NUM_BARREL),
    .NUM_ENDCAP(NUM_ENDCAP)
) u_ref (
    .clk_sys        (clk_sys),
    .rst_sys_n      (rst_sys_n),
    .tim_run        (tim_run),
    .tim_phase      (tim_phase),
    .rate_count_q   (1'b1),
    .rate_set_q     (1'b0),
    .rate_link_q    (m_link_q),
    .rate_acc_clear (1'b0),
    .dec_slice_rec_q(dec_slice_rec_q),
    .dec_slice_rem_q(dec_slice_rem_q),
    .mlt_count_q    (mlt_count_q),
    .xch_used       (xch_used),
    .rate_take      (1'b0),
    .rate_take_set  (1'b0),
    .rate_take_word ('0),
    .acc_take_q     (m_ref_take_q)
);
