// Miter of the two-link calibration engine and a copy with a mutated reset value of a saved field.
module smp_calib_saved_fv (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_run,
    input logic tim_strobe,
    input logic [3:0] tim_phase,
    input logic [11:0] tim_bc,
    input logic tim_last,
    input logic tim_bcr_xing,
    input logic tim_bcr_phase_err,
    input logic [11:0] cfg_orbit_len,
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
    input logic [31:0] rbus_wmask,
    input logic rbus_cal_wr
);

  `include "smp_calib_states.vh"

  localparam int OUT_W = 32 + 1 + 1 + 1 + 7 + 4 + 1 + 3 + 3 + 12 + 2 + 2;

  // The proof starts from reset, as the chip does.
  logic started_r = 1'b0;
  always_ff @(posedge clk_sys) started_r <= 1'b1;

  wire rst_n = rst_sys_n && started_r;
  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  // BOTH COPIES ON THE SAME INPUTS
  `define SMP_SAVED_COPY(MODULE, INSTANCE, OUT) \
  MODULE #( \
      .NUM_BARREL(1), \
      .NUM_ENDCAP(1) \
  ) INSTANCE ( \
      .clk_sys          (clk_sys), \
      .rst_sys_n        (rst_n), \
      .tim_run          (tim_run), \
      .tim_strobe       (tim_strobe), \
      .tim_phase        (tim_phase), \
      .tim_bc           (tim_bc), \
      .tim_last         (tim_last), \
      .tim_bcr_xing     (tim_bcr_xing), \
      .tim_bcr_phase_err(tim_bcr_phase_err), \
      .cfg_orbit_len    (cfg_orbit_len), \
      .cfg_bc_load      (cfg_bc_load), \
      .cfg_trig_age     (cfg_trig_age), \
      .lnk_status       (lnk_status), \
      .lnk_bcid         (lnk_bcid), \
      .lnk_err_evt      (lnk_err_evt), \
      .cfg_mask         (cfg_mask), \
      .cfg_wr_delay     (cfg_wr_delay), \
      .cfg_rd_offset    (cfg_rd_offset), \
      .cfg_bcid_ofs     (cfg_bcid_ofs), \
      .lnk_in_use       (lnk_in_use), \
      .rbus_addr        (rbus_addr), \
      .rbus_wdata       (rbus_wdata), \
      .rbus_wmask       (rbus_wmask), \
      .rbus_cal_wr      (rbus_cal_wr), \
      .rbus_cal_rdata   (OUT[31:0]), \
      .rbus_cal_refuse  (OUT[32]), \
      .cal_irq          (OUT[33]), \
      .cal_cfg_wr       (OUT[34]), \
      .cal_cfg_link     (OUT[41:35]), \
      .cal_cfg_en       (OUT[45:42]), \
      .cal_cfg_mask     (OUT[46]), \
      .cal_cfg_wr_delay (OUT[49:47]), \
      .cal_cfg_rd_offset(OUT[52:50]), \
      .cal_cfg_bcid_ofs (OUT[64:53]), \
      .cal_align_req    (OUT[66:65]), \
      .cal_active       (OUT[68:67]) \
  );

  `SMP_SAVED_COPY(smp_calib, u_gold, gold_out)
  `SMP_SAVED_COPY(smp_calib_mutant, u_mutant, mutant_out)

  // STATE OF THE TWO COPIES
  // The saved offset fields may differ only before the engine has taken up
  // a link, because the take-up loads both and only ST_RESTORE reads them.
  // Every other register is equal, which makes the output equality inductive.
  `define SMP_SAVED_STATE(u) { \
      u.cal_state_r, u.cal_link_r, u.cal_step_r, u.cal_try_r, \
      u.cal_cyc_r, u.cal_xing_r, u.cal_bad_r, u.cal_up_clear_r, \
      u.cal_late_r, u.cal_err_r, u.cal_up_d_r, u.cal_alive_d_r, \
      u.cal_age_r, u.cal_ref_r, u.cal_exp_r, u.cal_border_r, \
      u.cal_broken_r, u.cal_map_r, u.cal_hit_r, u.cal_hit_k_r, \
      u.cal_target_ok_r, u.cal_code_r, u.cal_failed_r, u.cal_mode_r, \
      u.cal_observe_r, u.cal_retries_r, u.cal_sticky_r, u.cal_sel_r, \
      u.cal_result_r, u.last_link_r, u.last_code_r, u.last_border_r, \
      u.last_map_r, u.last_age_min_r, u.last_age_old_r, u.view_group_r, \
      u.cal_admitted_r, u.cal_saved_mask_r, u.cal_saved_delay_r, \
      u.last_restored_r \
  }

  wire saved_differ = u_gold.cal_saved_offset_r != u_mutant.cal_saved_offset_r ||
      u_gold.cal_saved_bcid_ofs_r != u_mutant.cal_saved_bcid_ofs_r;
  wire before_link = u_gold.cal_state_r == ST_IDLE || u_gold.cal_state_r == ST_SEEK ||
      u_gold.cal_state_r == ST_END;

  always_comb begin
    if (started_r) begin
      assert (gold_out == mutant_out);
      assert (`SMP_SAVED_STATE(u_gold) == `SMP_SAVED_STATE(u_mutant));
      assert (!saved_differ || before_link);
    end
  end

endmodule
