// Proof harness of smp_calib: a run ends within the time bound of the specification, whatever the links do.
module smp_calib_fv #(
    parameter int RETRIES = 0,
    parameter int OBSERVE = 1
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_run,
    input logic tim_strobe,
    input logic tim_last,
    input logic [3:0] tim_phase,
    input logic [11:0] tim_bc,
    input logic tim_bcr_xing,
    input logic tim_bcr_phase_err,
    input logic [11:0] cfg_bc_load,
    input logic [11:0] cfg_trig_age,
    input logic [17:0] lnk_status,
    input logic [27:0] lnk_bcid,
    input logic [5:0] lnk_err_evt,
    input logic [1:0] cfg_mask,
    input logic [5:0] cfg_wr_delay,
    input logic [5:0] cfg_rd_offset,
    input logic [23:0] cfg_bcid_ofs,
    input logic [1:0] lnk_in_use,
    input logic [9:0] rbus_addr,
    input logic [31:0] rbus_wdata,
    input logic [3:0] rbus_strb,
    input logic rbus_cal_wr
);

  localparam int NL = 2;
  localparam logic [11:0] ORBIT = 12'd16;

  logic [31:0] rbus_cal_rdata;
  logic rbus_cal_refuse;
  logic cal_irq;
  logic cal_cfg_wr;
  logic [6:0] cal_cfg_link;
  logic [3:0] cal_cfg_en;
  logic cal_cfg_mask;
  logic [2:0] cal_cfg_wr_delay;
  logic [2:0] cal_cfg_rd_offset;
  logic [11:0] cal_cfg_bcid_ofs;
  logic [NL-1:0] cal_align_req;
  logic [NL-1:0] cal_active;
  wire [31:0] rbus_wmask = {{8{rbus_strb[3]}}, {8{rbus_strb[2]}}, {8{rbus_strb[1]}}, {8{rbus_strb[0]}}};

  smp_calib #(
      .NUM_BARREL(1),
      .NUM_ENDCAP(1)
  ) u_dut (
      .clk_sys          (clk_sys),
      .rst_sys_n        (rst_sys_n),
      .tim_run          (tim_run),
      .tim_strobe       (tim_strobe),
      .tim_last         (tim_last),
      .tim_phase        (tim_phase),
      .tim_bc           (tim_bc),
      .tim_bcr_xing     (tim_bcr_xing),
      .tim_bcr_phase_err(tim_bcr_phase_err),
      .cfg_orbit_len    (ORBIT),
      .cfg_bc_load      (cfg_bc_load),
      .cfg_trig_age     (cfg_trig_age),
      .lnk_status       (lnk_status),
      .lnk_bcid         (lnk_bcid),
      .lnk_err_evt      (lnk_err_evt),
      .cfg_mask         (cfg_mask),
      .cfg_wr_delay     (cfg_wr_delay),
      .cfg_rd_offset    (cfg_rd_offset),
      .cfg_bcid_ofs     (cfg_bcid_ofs),
      .lnk_in_use       (lnk_in_use),
      .rbus_addr        (rbus_addr),
      .rbus_wdata       (rbus_wdata),
      .rbus_wmask       (rbus_wmask),
      .rbus_cal_wr      (rbus_cal_wr),
      .rbus_cal_rdata   (rbus_cal_rdata),
      .rbus_cal_refuse  (rbus_cal_refuse),
      .cal_irq          (cal_irq),
      .cal_cfg_wr       (cal_cfg_wr),
      .cal_cfg_link     (cal_cfg_link),
      .cal_cfg_en       (cal_cfg_en),
      .cal_cfg_mask     (cal_cfg_mask),
      .cal_cfg_wr_delay (cal_cfg_wr_delay),
      .cal_cfg_rd_offset(cal_cfg_rd_offset),
      .cal_cfg_bcid_ofs (cal_cfg_bcid_ofs),
      .cal_align_req    (cal_align_req),
      .cal_active       (cal_active)
  );

  // START IN RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_sys) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_sys_n);
    assume (cfg_bc_load < ORBIT);
    assume (cfg_trig_age < ORBIT);
  end

  // ENGINE STATE
  // A run starts only with the configuration of the task, so the bound terms
  // take it as constants and stay linear for the solver.
  localparam int VIEW_LAT = 1;

  wire start = rbus_cal_wr && rbus_addr == 10'd1 && rbus_strb[0] && rbus_wdata[0] && !rbus_cal_refuse;

  always_comb begin
    if (start) assume (u_dut.cal_retries_r == RETRIES && u_dut.cal_observe_r == OBSERVE);
  end

  wire cal_busy = u_dut.cal_busy;
  wire [3:0] cal_state_r = u_dut.cal_state_r;
  wire [6:0] cal_link_r = u_dut.cal_link_r;
  wire [3:0] cal_step_r = u_dut.cal_step_r;
  wire [3:0] cal_try_r = u_dut.cal_try_r;
  wire [3:0] cal_cyc_r = u_dut.cal_cyc_r;
  wire [12:0] cal_xing_r = u_dut.cal_xing_r;
  wire [NL-1:0] cal_sel_r = u_dut.cal_sel_r;
  wire [3:0] cal_retries_r = RETRIES;
  wire [7:0] cal_observe_r = OBSERVE;
  wire [11:0] cfg_orbit_len = ORBIT;
  wire cfg_frozen = !cal_busy || (u_dut.cal_retries_r == RETRIES && u_dut.cal_observe_r == OBSERVE);

  `include "smp_calib_states.vh"
  `include "dv/checkers/smp_calib_bound.svh"

  // PROPERTIES
  wire checked = rst_sys_n && !init_q;

  always_comb begin
    if (checked) begin
      assert (cfg_frozen);
      assert (bnd_state_ok);
      assert (bnd_wait_ok);
      assert (bnd_index_ok);
      assert (bnd_link_forward);
      assert (bnd_step_forward);
      assert (bnd_left_ok);
    end
  end

endmodule
