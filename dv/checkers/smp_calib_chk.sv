// Assertions on the calibration engine: run time bound, one active link, pulses, writes and refusals.
module smp_calib_chk #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
) (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic [11:0] cfg_orbit_len,
    input logic [9:0] rbus_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] rbus_wdata,
    input logic [31:0] rbus_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rbus_cal_wr,
    input logic rbus_cal_refuse,
    input logic cal_cfg_wr,
    input logic [6:0] cal_cfg_link,
    input logic [3:0] cal_cfg_en,
    input logic cal_cfg_mask,
    input logic [2:0] cal_cfg_wr_delay,
    input logic [2:0] cal_cfg_rd_offset,
    input logic [11:0] cal_cfg_bcid_ofs,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] cal_align_req,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] cal_active,
    input logic cal_busy,
    input logic [NUM_BARREL+NUM_ENDCAP-1:0] cal_sel_r,
    input logic [3:0] cal_state_r,
    input logic [6:0] cal_link_r,
    input logic [3:0] cal_step_r,
    input logic [3:0] cal_try_r,
    input logic [3:0] cal_cyc_r,
    input logic [12:0] cal_xing_r,
    input logic [7:0] cal_observe_r,
    input logic [3:0] cal_retries_r,
    input logic cal_mode_r,
    input logic [2:0] cal_code_r,
    input logic cal_admitted_r,
    input logic cal_saved_mask_r,
    input logic [2:0] cal_saved_delay_r,
    input logic [2:0] cal_saved_offset_r,
    input logic [11:0] cal_saved_bcid_ofs_r
);

  localparam int NL = NUM_BARREL + NUM_ENDCAP;
  localparam int VIEW_LAT = (NL > 32) ? 2 : 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "smp_calib_states.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "dv/checkers/smp_calib_bound.svh"

  // RUN TIME BOUND
  a_state :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) bnd_state_ok);

  a_wait_timeout :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) bnd_wait_ok);

  a_index_range :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) bnd_index_ok);

  a_link_forward :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) bnd_link_forward);

  a_step_forward :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) bnd_step_forward);

  a_time_left :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) bnd_left_ok);

  // LINKS
  a_one_active :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) $onehot0(cal_active));

  a_active_selected :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) (cal_active & ~cal_sel_r) == '0);

  a_req_active :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) (cal_align_req & ~cal_active) == '0);

  a_cfg_selected :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_cfg_wr |-> int'(cal_cfg_link) < NL && (cal_sel_r & cal_active) == (NL'(1) << cal_cfg_link));

  a_ready_quiet :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_state_r == ST_READY |-> !cal_cfg_wr && cal_align_req == '0);

  a_idle_quiet :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    !cal_busy |-> !cal_cfg_wr && cal_active == '0 && cal_align_req == '0);

  // RESTORE
  localparam logic [2:0] CODE_DONE = 3'd1;

  a_restore_admitted :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_state_r == ST_RESTORE |-> cal_admitted_r && cal_code_r != CODE_DONE);

  a_restore_write :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_state_r == ST_RESTORE |-> cal_cfg_wr && cal_cfg_en == 4'hF && cal_align_req != '0 &&
      cal_cfg_mask == cal_saved_mask_r && cal_cfg_wr_delay == cal_saved_delay_r &&
      cal_cfg_rd_offset == cal_saved_offset_r && cal_cfg_bcid_ofs == cal_saved_bcid_ofs_r);

  a_restore_then_release :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_state_r == ST_RESTORE |=> cal_state_r == ST_RESTORE_WAIT);

  // An admitted link gets MASK set only back from its own copy.
  a_admitted_not_masked :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_cfg_wr && cal_cfg_en[0] && cal_cfg_mask && cal_admitted_r |->
      cal_state_r == ST_RESTORE && cal_saved_mask_r);

  a_failed_not_admitted_masked :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_state_r == ST_LINK_END && cal_code_r != CODE_DONE && !cal_admitted_r |->
      cal_cfg_wr && cal_cfg_en == 4'h1 && cal_cfg_mask);

  generate
    for (genvar code = 2; code <= 6; code++) begin : g_cover
      c_restored :
      cover property (@(posedge clk_sys) disable iff (!rst_sys_n)
        cal_state_r == ST_LINK_END && cal_admitted_r && cal_code_r == 3'(code));
      c_not_restored :
      cover property (@(posedge clk_sys) disable iff (!rst_sys_n)
        cal_state_r == ST_LINK_END && !cal_admitted_r && cal_code_r == 3'(code));
    end
  endgenerate

  // REGISTER BUS
  wire wr_cfg = rbus_cal_wr && rbus_addr == 10'd0;
  wire wr_cmd_start = rbus_cal_wr && rbus_addr == 10'd1 && rbus_wmask[0] && rbus_wdata[0];
  wire wr_sel = rbus_cal_wr && rbus_addr[9:2] == 8'd1;
  wire [7:0] new_observe = (cal_observe_r & ~rbus_wmask[15:8]) | (rbus_wdata[15:8] & rbus_wmask[15:8]);

  a_refuse_only_write :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) rbus_cal_refuse |-> rbus_cal_wr);

  a_refuse_busy :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    cal_busy && (wr_cfg || wr_cmd_start || wr_sel) |-> rbus_cal_refuse);

  a_refuse_rule :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    !cal_busy && rbus_cal_wr |-> rbus_cal_refuse == (wr_cfg && new_observe == 8'd0));

  a_refused_cfg_kept :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    wr_cfg && rbus_cal_refuse |=> $stable(cal_observe_r) && $stable(cal_retries_r)
                                  && $stable(cal_mode_r));

  a_refused_sel_kept :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    wr_sel && rbus_cal_refuse |=> $stable(cal_sel_r));

  a_start_busy :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
    !cal_busy && wr_cmd_start |=> cal_busy || $countones($past(cal_sel_r)) == 0);

endmodule

bind smp_calib smp_calib_chk #(
    .NUM_BARREL(NUM_BARREL),
    .NUM_ENDCAP(NUM_ENDCAP)
) u_calib_chk (
    .clk_sys        (clk_sys),
    .rst_sys_n      (rst_sys_n),
    .cfg_orbit_len  (cfg_orbit_len),
    .rbus_addr      (rbus_addr),
    .rbus_wdata     (rbus_wdata),
    .rbus_wmask     (rbus_wmask),
    .rbus_cal_wr    (rbus_cal_wr),
    .rbus_cal_refuse(rbus_cal_refuse),
    .cal_cfg_wr     (cal_cfg_wr),
    .cal_cfg_link   (cal_cfg_link),
    .cal_cfg_en     (cal_cfg_en),
    .cal_cfg_mask   (cal_cfg_mask),
    .cal_cfg_wr_delay(cal_cfg_wr_delay),
    .cal_cfg_rd_offset(cal_cfg_rd_offset),
    .cal_cfg_bcid_ofs(cal_cfg_bcid_ofs),
    .cal_align_req  (cal_align_req),
    .cal_active     (cal_active),
    .cal_busy       (cal_busy),
    .cal_sel_r      (cal_sel_r),
    .cal_state_r    (cal_state_r),
    .cal_link_r     (cal_link_r),
    .cal_step_r     (cal_step_r),
    .cal_try_r      (cal_try_r),
    .cal_cyc_r      (cal_cyc_r),
    .cal_xing_r     (cal_xing_r),
    .cal_observe_r  (cal_observe_r),
    .cal_retries_r  (cal_retries_r),
    .cal_mode_r     (cal_mode_r),
    .cal_code_r     (cal_code_r),
    .cal_admitted_r (cal_admitted_r),
    .cal_saved_mask_r(cal_saved_mask_r),
    .cal_saved_delay_r(cal_saved_delay_r),
    .cal_saved_offset_r(cal_saved_offset_r),
    .cal_saved_bcid_ofs_r(cal_saved_bcid_ofs_r)
);
