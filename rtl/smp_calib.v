// Calibration engine, one for all links: write-side delay sweep, read-side offset scan and result.
module smp_calib #(
    parameter integer NUM_BARREL = 8,
    parameter integer NUM_ENDCAP = 16
) (
    input clk_sys,
    input rst_sys_n,

    // TIMING
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine keeps its own crossing count for timeouts, so that it also
    // ends while the timing unit is stopped.
    input tim_run,
    input tim_strobe,
    input [3:0] tim_phase,
    input [11:0] tim_bc,
    /* verilator lint_on UNUSEDSIGNAL */
    input tim_last,
    input tim_bcr_xing,
    input tim_bcr_phase_err,

    // GLOBAL CONFIGURATION
    input [11:0] cfg_orbit_len,
    input [11:0] cfg_bc_load,
    input [11:0] cfg_trig_age,

    // LINK STATE
    input [ 9*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_status,
    input [14*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_bcid,
    input [ 3*(NUM_BARREL+NUM_ENDCAP)-1:0] lnk_err_evt,

    // LINK CONFIGURATION
    input [   NUM_BARREL+NUM_ENDCAP-1:0] cfg_mask,
    input [ 3*(NUM_BARREL+NUM_ENDCAP)-1:0] cfg_wr_delay,
    input [ 3*(NUM_BARREL+NUM_ENDCAP)-1:0] cfg_rd_offset,
    input [12*(NUM_BARREL+NUM_ENDCAP)-1:0] cfg_bcid_ofs,
    input [   NUM_BARREL+NUM_ENDCAP-1:0] lnk_in_use,

    // REGISTER BUS
    input [9:0] rbus_addr,
    input [31:0] rbus_wdata,
    input [31:0] rbus_wmask,
    input rbus_cal_wr,
    output [31:0] rbus_cal_rdata,
    output rbus_cal_refuse,
    output cal_irq,

    // RESULTS AND LINK CONTROL
    output cal_cfg_wr,
    output [6:0] cal_cfg_link,
    output [3:0] cal_cfg_en,
    output cal_cfg_mask,
    output [2:0] cal_cfg_wr_delay,
    output [2:0] cal_cfg_rd_offset,
    output [11:0] cal_cfg_bcid_ofs,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cal_align_req,
    output [NUM_BARREL+NUM_ENDCAP-1:0] cal_active
);

  `include "smp_defs.vh"
  `include "smp_build.vh"
  `include "smp_regmap.vh"

  // VIEW MULTIPLEXER
  // Links are selected in groups of 32 in the first stage and the groups in
  // the second, with a register after each stage. The small build has one
  // group and skips the second register.
  localparam integer GROUP = 32;
  localparam integer NUM_GROUPS = (SMP_NL + GROUP - 1) / GROUP;
  localparam integer VIEW_LAT = (NUM_GROUPS > 1) ? 2 : 1;
  localparam integer VIEW_W = 21;  // {err[2:0], ok, bcid[11:0], up, alive, busy, missed, reset}

  // STATES
  `include "smp_calib_states.vh"

  localparam [2:0] SWEEP_OFFSET = 3'd4;
  localparam [3:0] XING_LAST = 4'd10;
  localparam [12:0] BUSY_TIMEOUT = 13'd16;

  localparam [9:0] A_CFG = 10'd0;
  localparam [9:0] A_CMD = 10'd1;
  localparam [9:0] A_STATUS = 10'd2;
  localparam [9:0] A_STICKY = 10'd3;
  localparam [9:0] A_LAST = 10'd8;
  localparam [9:0] A_AGES = 10'd9;
  localparam [7:0] A_RESULT = 8'h40;

  localparam integer EN_MASK = 0;
  localparam integer EN_DELAY = 1;
  localparam integer EN_OFFSET = 2;
  localparam integer EN_BCID_OFS = 3;

  genvar l;

  // REGISTERS
  reg [3:0] cal_state_r;
  reg [6:0] cal_link_r;  // link pointer, under calibration while active
  reg [3:0] cal_step_r;
  reg [3:0] cal_try_r;
  reg [3:0] cal_cyc_r;  // cycle inside the current timer crossing
  reg [12:0] cal_xing_r;  // crossings since the wait started
  reg cal_bad_r;  // the sample of this attempt is invalid
  reg cal_up_clear_r;  // UP when ALIGN_BUSY cleared
  reg cal_late_r;  // attempt ended on a timeout
  reg cal_err_r;  // error seen in the observation window
  reg cal_up_d_r;
  reg cal_alive_d_r;
  reg [11:0] cal_age_r;
  reg [11:0] cal_ref_r;  // age of write step 0, then age_min
  reg [11:0] cal_exp_r;  // age of the last error-free offset
  reg [2:0] cal_border_r;
  reg cal_broken_r;  // write-side samples show more than one border
  reg [7:0] cal_map_r;
  reg cal_hit_r;  // target age met at an error-free offset
  reg [2:0] cal_hit_k_r;
  reg cal_target_ok_r;  // an error-free offset follows the target
  reg [2:0] cal_code_r;
  reg cal_failed_r;

  // Copy of the link's LNK_CFG fields at take-up, written back on a failure.
  reg cal_admitted_r;
  reg cal_saved_mask_r;
  reg [2:0] cal_saved_delay_r;
  reg [2:0] cal_saved_offset_r;
  reg [11:0] cal_saved_bcid_ofs_r;

  reg cal_mode_r;
  reg [7:0] cal_observe_r;
  reg [3:0] cal_retries_r;
  reg [1:0] cal_sticky_r;
  reg [SMP_NL-1:0] cal_sel_r;
  reg [3*SMP_NL-1:0] cal_result_r;

  reg [6:0] last_link_r;
  reg [2:0] last_code_r;
  reg [2:0] last_border_r;
  reg [7:0] last_map_r;
  reg [11:0] last_age_min_r;
  reg [11:0] last_age_old_r;
  reg last_restored_r;

  wire cal_busy = cal_state_r != ST_IDLE;
  wire cal_in_link = cal_state_r >= ST_READY && cal_state_r <= ST_LINK_END;
  wire cal_scan = cal_step_r[3];
  wire [2:0] cal_k = cal_step_r[2:0];

  // LINK VIEW
  wire [VIEW_W*SMP_NL-1:0] view_all;
  reg [VIEW_W*NUM_GROUPS-1:0] view_group_r;
  wire [VIEW_W-1:0] view;

  generate
    for (l = 0; l < SMP_NL; l = l + 1) begin : g_view
      wire [8:0] status = lnk_status[9*l+:9];
      assign view_all[VIEW_W*l+:VIEW_W] = {
        lnk_err_evt[3*l+:3],
        lnk_bcid[14*l+:13],
        status[SMP_LNK_ST_UP],
        status[SMP_LNK_ST_ALIVE],
        status[SMP_LNK_ST_ALIGN_BUSY],
        status[SMP_LNK_ST_START_MISSED],
        status[SMP_LNK_ST_RESET]
      };
      wire unused_status = ^{
        status[SMP_LNK_ST_LOCK],
        status[SMP_LNK_ST_RUN],
        status[SMP_LNK_ST_ADMITTED],
        status[SMP_LNK_ST_SNAP_PEND],
        lnk_bcid[14*l+13]
      };
    end

    for (l = 0; l < NUM_GROUPS; l = l + 1) begin : g_group
      localparam integer First = l * GROUP;
      localparam integer Size = (SMP_NL - First < GROUP) ? SMP_NL - First : GROUP;
      wire [VIEW_W*Size-1:0] members = view_all[VIEW_W*First+:VIEW_W*Size];
      wire [4:0] member = cal_link_r[4:0];

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          view_group_r[VIEW_W*l+:VIEW_W] <= {VIEW_W{1'b0}};
        end else if ({27'd0, member} < Size) begin
          view_group_r[VIEW_W*l+:VIEW_W] <= members[VIEW_W*member+:VIEW_W];
        end else begin
          view_group_r[VIEW_W*l+:VIEW_W] <= {VIEW_W{1'b0}};
        end
      end
    end

    if (NUM_GROUPS > 1) begin : g_second
      reg [VIEW_W-1:0] view_r;
      wire [1:0] group = cal_link_r[6:5];

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          view_r <= {VIEW_W{1'b0}};
        end else if ({30'd0, group} < NUM_GROUPS) begin
          view_r <= view_group_r[VIEW_W*group+:VIEW_W];
        end else begin
          view_r <= {VIEW_W{1'b0}};
        end
      end

      assign view = view_r;
    end else begin : g_single
      wire [1:0] unused_group = cal_link_r[6:5];
      assign view = view_group_r;
    end
  endgenerate

  wire view_reset = view[0];
  wire view_missed = view[1];
  wire view_busy = view[2];
  wire view_alive = view[3];
  wire view_up = view[4];
  wire [11:0] view_bcid = view[16:5];
  wire view_ok = view[17];
  wire view_rx_err = view[20];
  wire view_any_err = |view[20:18];

  // A fall of UP without a new alignment, or of ALIVE, is a LINK_DOWN event.
  wire view_down = view_reset || (cal_up_d_r && !view_up && !view_busy) ||
      (cal_alive_d_r && !view_alive);

  // TIMER
  // Waits are timed in crossings of eleven cycles from their start.
  wire [12:0] cal_xing_next = cal_xing_r + 13'd1;
  wire cal_settled = cal_xing_r != 13'd0 || cal_cyc_r >= VIEW_LAT[3:0];
  wire busy_timeout = cal_xing_r >= BUSY_TIMEOUT;
  wire bcr_timeout = cal_xing_r >= {1'b0, cfg_orbit_len} + 13'd2;
  wire observe_end = cal_xing_r == {5'd0, cal_observe_r} && cal_cyc_r == VIEW_LAT[3:0] - 4'd1;

  // ARITHMETIC
  // Ages are taken modulo ORBIT_LEN by compare and subtract, with every
  // operand below ORBIT_LEN.
  wire [12:0] age_diff = {1'b0, cfg_bc_load} - {1'b0, view_bcid};
  wire [11:0] age_wrap = age_diff[11:0] + cfg_orbit_len;
  wire [11:0] age_next = age_diff[12] ? age_wrap : age_diff[11:0];
  wire [11:0] inc_in = cal_scan ? cal_exp_r : cal_age_r;
  wire [11:0] inc_sum = inc_in + 12'd1;
  wire [11:0] inc_out = (inc_sum == cfg_orbit_len) ? 12'd0 : inc_sum;
  wire age_same = cal_age_r == cal_ref_r;
  wire age_border = inc_out == cal_ref_r;  // BCID one above step 0
  wire age_next_in_scan = inc_out == cal_age_r;  // age_k = age_(k-1) + 1
  wire age_target = cal_age_r == cfg_trig_age;

  // SAMPLE
  wire sample_now = tim_last && tim_bcr_xing;
  // In the scan a latch of a damaged frame is a valid sample of an offset
  // that is not error-free, because the read meets the write there.
  wire sample_frame = cal_scan ? !view_ok || view_bcid < cfg_orbit_len :
      view_ok && view_bcid < cfg_orbit_len;
  wire sample_valid = !cal_bad_r && cal_up_clear_r && !cal_late_r && sample_frame;
  wire border_found = cal_step_r != 4'd0 && cal_border_r == 3'd0 && !age_same;
  wire border_broken = cal_step_r != 4'd0 &&
      ((cal_border_r == 3'd0) ? !age_border && !age_same : !age_border);
  wire attempts_left = cal_try_r != cal_retries_r;
  wire scan_free = !cal_err_r && (cal_k == 3'd0 || age_next_in_scan);

  // OFFSETS AND RESULT VALUES
  wire [2:0] stored_delay = cal_border_r + 3'd4;
  wire [2:0] offset_min = (stored_delay == 3'd0) ? 3'd6 : 3'd5;
  wire [2:0] offset_scan = offset_min - cal_k;
  wire [2:0] offset_final = cal_mode_r ? offset_min - cal_hit_k_r : offset_min;
  wire [11:0] bcid_ofs_final = cal_mode_r ? cfg_trig_age : cal_ref_r;
  wire result_ok = !cal_mode_r || cal_target_ok_r;

  // SELECTED LINKS
  wire sel_any = |cal_sel_r;
  wire [127:0] sel_padded = {{(128 - SMP_NL) {1'b0}}, cal_sel_r};
  wire sel_here = sel_padded[cal_link_r];
  wire link_last = {25'd0, cal_link_r} == SMP_NL - 1;

  // TAKE-UP COPY
  wire [127:0] mask_padded = {{(128 - SMP_NL) {1'b0}}, cfg_mask};
  wire [127:0] admit_padded = {{(128 - SMP_NL) {1'b0}}, lnk_in_use};
  wire [383:0] delay_padded = {{(384 - 3 * SMP_NL) {1'b0}}, cfg_wr_delay};
  wire [383:0] offset_padded = {{(384 - 3 * SMP_NL) {1'b0}}, cfg_rd_offset};
  wire [1535:0] bcid_ofs_padded = {{(1536 - 12 * SMP_NL) {1'b0}}, cfg_bcid_ofs};
  wire [3:0] fail_state = cal_admitted_r ? ST_RESTORE : ST_LINK_END;
  wire restored = cal_admitted_r && cal_code_r != SMP_CAL_DONE;

  // REGISTER BUS DECODE
  wire [31:0] cfg_word;
  wire [31:0] cfg_merged = (cfg_word & ~rbus_wmask) | (rbus_wdata & rbus_wmask);
  wire wr_cfg = rbus_cal_wr && rbus_addr == A_CFG;
  wire wr_cmd = rbus_cal_wr && rbus_addr == A_CMD;
  wire wr_sticky = rbus_cal_wr && rbus_addr == A_STICKY;
  wire wr_sel = rbus_cal_wr && rbus_addr[9:2] == 8'd1;
  wire start_req = wr_cmd && rbus_wmask[SMP_CAL_CMD_START] && rbus_wdata[SMP_CAL_CMD_START];
  wire refuse_cfg = wr_cfg && (cal_busy || cfg_merged[SMP_CAL_CFG_OBSERVE_LSB+:8] == 8'd0);
  wire start = start_req && !cal_busy;

  // The write strobe arrives late in the cycle, so the refusal is decoded
  // from address and data first and gated by the strobe last.
  wire refuse_cfg_data = cal_busy || cfg_merged[SMP_CAL_CFG_OBSERVE_LSB+:8] == 8'd0;
  wire refuse_start = rbus_wmask[SMP_CAL_CMD_START] && rbus_wdata[SMP_CAL_CMD_START] && cal_busy;
  wire refuse_any = (rbus_addr == A_CFG && refuse_cfg_data) ||
      (rbus_addr[9:2] == 8'd1 && cal_busy) || (rbus_addr == A_CMD && refuse_start);
  wire refuse = rbus_cal_wr && refuse_any;

  // ENGINE
  // Every wait has a timeout, and every other state is left in one cycle, so
  // the run ends within the bound of the specification.
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      cal_state_r <= ST_IDLE;
      cal_link_r <= 7'd0;
      cal_step_r <= 4'd0;
      cal_try_r <= 4'd0;
      cal_cyc_r <= 4'd0;
      cal_xing_r <= 13'd0;
      cal_bad_r <= 1'b0;
      cal_up_clear_r <= 1'b0;
      cal_late_r <= 1'b0;
      cal_err_r <= 1'b0;
      cal_up_d_r <= 1'b0;
      cal_alive_d_r <= 1'b0;
      cal_age_r <= 12'd0;
      cal_ref_r <= 12'd0;
      cal_exp_r <= 12'd0;
      cal_border_r <= 3'd0;
      cal_broken_r <= 1'b0;
      cal_map_r <= 8'd0;
      cal_hit_r <= 1'b0;
      cal_hit_k_r <= 3'd0;
      cal_target_ok_r <= 1'b0;
      cal_code_r <= SMP_CAL_NONE;
      cal_failed_r <= 1'b0;
      cal_admitted_r <= 1'b0;
      cal_saved_mask_r <= 1'b0;
      cal_saved_delay_r <= 3'd0;
      cal_saved_offset_r <= 3'd0;
      cal_saved_bcid_ofs_r <= 12'd0;
    end else begin
      cal_up_d_r <= view_up;
      cal_alive_d_r <= view_alive;

      if (cal_cyc_r == XING_LAST) begin
        cal_cyc_r  <= 4'd0;
        cal_xing_r <= cal_xing_next;
      end else begin
        cal_cyc_r <= cal_cyc_r + 4'd1;
      end

      case (cal_state_r)
        ST_IDLE: begin
          if (start) begin
            cal_state_r  <= ST_SEEK;
            cal_link_r   <= 7'd0;
            cal_failed_r <= 1'b0;
          end
        end

        ST_SEEK: begin
          if (sel_any && sel_here) begin
            cal_state_r <= ST_READY;
            cal_cyc_r <= 4'd0;
            cal_xing_r <= 13'd0;
            cal_step_r <= 4'd0;
            cal_try_r <= 4'd0;
            cal_border_r <= 3'd0;
            cal_broken_r <= 1'b0;
            cal_map_r <= 8'd0;
            cal_hit_r <= 1'b0;
            cal_target_ok_r <= 1'b0;
            cal_admitted_r <= admit_padded[cal_link_r];
            cal_saved_mask_r <= mask_padded[cal_link_r];
            cal_saved_delay_r <= delay_padded[3*cal_link_r+:3];
            cal_saved_offset_r <= offset_padded[3*cal_link_r+:3];
            cal_saved_bcid_ofs_r <= bcid_ofs_padded[12*cal_link_r+:12];
          end else if (!sel_any || link_last) begin
            cal_state_r <= ST_END;
          end else begin
            cal_link_r <= cal_link_r + 7'd1;
          end
        end

        // A pulse still in flight from before the run must finish before
        // the first step writes WR_DELAY, which the link samples at the pulse.
        ST_READY: begin
          if (cal_settled && !view_busy) begin
            cal_state_r <= ST_STEP;
          end else if (busy_timeout) begin
            cal_state_r <= fail_state;
            cal_code_r  <= SMP_CAL_TIMEOUT;
          end
        end

        ST_STEP: begin
          cal_state_r <= ST_BUSY;
          cal_cyc_r <= 4'd0;
          cal_xing_r <= 13'd0;
          cal_bad_r <= 1'b0;
          cal_up_clear_r <= 1'b0;
          cal_late_r <= 1'b0;
        end

        ST_BUSY: begin
          if (cal_settled) cal_bad_r <= cal_bad_r || view_reset || view_rx_err || view_down;
          if (tim_bcr_phase_err) cal_bad_r <= 1'b1;
          if (cal_settled && !view_busy) begin
            cal_state_r <= ST_BCR;
            cal_up_clear_r <= view_up;
            cal_cyc_r <= 4'd0;
            cal_xing_r <= 13'd0;
          end else if (busy_timeout) begin
            cal_state_r <= ST_JUDGE;
            cal_late_r  <= 1'b1;
          end
        end

        ST_BCR: begin
          cal_bad_r <= cal_bad_r || view_reset || view_rx_err || view_down || view_missed ||
              tim_bcr_phase_err;
          if (sample_now) begin
            cal_state_r <= ST_AGE;
          end else if (bcr_timeout) begin
            cal_state_r <= ST_JUDGE;
            cal_late_r  <= 1'b1;
          end
        end

        ST_AGE: begin
          cal_state_r <= ST_JUDGE;
          cal_age_r   <= age_next;
          cal_err_r   <= cal_scan && !view_ok;
          if (!sample_valid) cal_bad_r <= 1'b1;
        end

        ST_JUDGE: begin
          if (cal_bad_r || cal_late_r) begin
            if (attempts_left) begin
              cal_state_r <= ST_STEP;
              cal_try_r   <= cal_try_r + 4'd1;
            end else begin
              cal_state_r <= fail_state;
              cal_code_r  <= cal_late_r ? SMP_CAL_TIMEOUT : SMP_CAL_LINK_ERRORS;
            end
          end else if (cal_scan && cal_err_r) begin
            cal_state_r <= ST_SCAN;
          end else if (cal_scan) begin
            cal_state_r <= ST_OBSERVE;
            cal_cyc_r   <= 4'd0;
            cal_xing_r  <= 13'd0;
          end else begin
            cal_state_r <= ST_STEP;
            cal_try_r   <= 4'd0;
            cal_step_r  <= cal_step_r + 4'd1;
            if (cal_step_r == 4'd0) cal_ref_r <= cal_age_r;
            if (border_found) cal_border_r <= cal_k;
            if (border_broken) cal_broken_r <= 1'b1;
            if (cal_step_r == 4'd7 && (cal_broken_r || border_broken)) begin
              cal_state_r <= fail_state;
              cal_code_r  <= SMP_CAL_NO_BORDER;
            end
          end
        end

        ST_OBSERVE: begin
          if (cal_settled && (view_any_err || !view_up)) cal_err_r <= 1'b1;
          if (observe_end) cal_state_r <= ST_SCAN;
        end

        ST_SCAN: begin
          if (scan_free) begin
            cal_map_r[offset_scan] <= 1'b1;
            cal_exp_r <= cal_age_r;
            if (cal_k == 3'd0) cal_ref_r <= cal_age_r;
            if (cal_hit_r) cal_target_ok_r <= 1'b1;
            if (age_target) begin
              cal_hit_r   <= 1'b1;
              cal_hit_k_r <= cal_k;
            end
          end

          if (!scan_free && cal_k == 3'd0) begin
            cal_state_r <= fail_state;
            cal_code_r  <= SMP_CAL_NO_WINDOW;
          end else if (!scan_free || cal_k == 3'd7) begin
            cal_state_r <= ST_RESULT;
          end else begin
            cal_state_r <= ST_STEP;
            cal_try_r   <= 4'd0;
            cal_step_r  <= cal_step_r + 4'd1;
          end
        end

        ST_RESULT: begin
          if (result_ok) begin
            cal_state_r <= ST_FINAL;
            cal_cyc_r   <= 4'd0;
            cal_xing_r  <= 13'd0;
          end else begin
            cal_state_r <= fail_state;
            cal_code_r  <= SMP_CAL_TARGET_OUTSIDE;
          end
        end

        ST_FINAL: begin
          if (cal_settled && !view_busy) begin
            cal_state_r <= ST_LINK_END;
            cal_code_r  <= SMP_CAL_DONE;
          end else if (busy_timeout) begin
            cal_state_r <= fail_state;
            cal_code_r  <= SMP_CAL_TIMEOUT;
          end
        end

        ST_RESTORE: begin
          cal_state_r <= ST_RESTORE_WAIT;
          cal_cyc_r   <= 4'd0;
          cal_xing_r  <= 13'd0;
        end

        // A timeout here keeps the code of the failure and the restored fields.
        ST_RESTORE_WAIT: begin
          if ((cal_settled && !view_busy) || busy_timeout) cal_state_r <= ST_LINK_END;
        end

        ST_LINK_END: begin
          if (cal_code_r != SMP_CAL_DONE) cal_failed_r <= 1'b1;
          if (link_last) begin
            cal_state_r <= ST_END;
          end else begin
            cal_state_r <= ST_SEEK;
            cal_link_r  <= cal_link_r + 7'd1;
          end
        end

        default: begin
          cal_state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // LINK CONTROL
  // Values are written in the cycle that needs them, from the engine
  // registers. The step write also sets RD_OFFSET, which takes effect at the
  // pulse requested in the same cycle.
  wire write_step = cal_state_r == ST_STEP;
  wire write_age = cal_state_r == ST_JUDGE && cal_scan && !cal_bad_r && !cal_late_r && !cal_err_r;
  wire write_final = cal_state_r == ST_RESULT && result_ok;
  wire write_fail = cal_state_r == ST_LINK_END && cal_code_r != SMP_CAL_DONE && !cal_admitted_r;
  wire write_restore = cal_state_r == ST_RESTORE;
  wire request = write_step || write_final || write_restore;

  assign cal_cfg_wr = write_step || write_age || write_final || write_fail || write_restore;
  assign cal_cfg_link = cal_link_r;
  assign cal_cfg_en[EN_MASK] = write_final || write_fail || write_restore;
  assign cal_cfg_en[EN_DELAY] = write_step || write_restore;
  assign cal_cfg_en[EN_OFFSET] = write_step || write_final || write_restore;
  assign cal_cfg_en[EN_BCID_OFS] = write_age || write_final || write_restore;
  assign cal_cfg_mask = write_restore ? cal_saved_mask_r : write_fail;
  assign cal_cfg_wr_delay = write_restore ? cal_saved_delay_r : cal_scan ? stored_delay : cal_k;
  assign cal_cfg_rd_offset = write_restore ? cal_saved_offset_r :
      write_final ? offset_final : cal_scan ? offset_scan : SWEEP_OFFSET;
  assign cal_cfg_bcid_ofs = write_restore ? cal_saved_bcid_ofs_r :
      write_final ? bcid_ofs_final : cal_age_r;

  generate
    for (l = 0; l < SMP_NL; l = l + 1) begin : g_ctrl
      wire here = cal_link_r == l;
      wire sel_write = wr_sel && !cal_busy && {30'd0, rbus_addr[1:0]} == l / 32 && rbus_wmask[l%32];
      assign cal_active[l] = here && cal_in_link;
      assign cal_align_req[l] = here && request;

      always @(posedge clk_sys or negedge rst_sys_n) begin
        if (!rst_sys_n) begin
          cal_sel_r[l] <= 1'b0;
          cal_result_r[3*l+:3] <= SMP_CAL_NONE;
        end else begin
          if (sel_write) cal_sel_r[l] <= rbus_wdata[l%32];
          if (start && cal_sel_r[l]) begin
            cal_result_r[3*l+:3] <= SMP_CAL_PENDING;
          end else if (cal_state_r == ST_LINK_END && here) begin
            cal_result_r[3*l+:3] <= cal_code_r;
          end
        end
      end
    end
  endgenerate

  // CONFIGURATION AND STICKY FLAGS
  wire [1:0] sticky_set = {cal_state_r == ST_END && cal_failed_r, cal_state_r == ST_END};
  wire [1:0] sticky_clr = wr_sticky ? rbus_wdata[1:0] & rbus_wmask[1:0] : 2'd0;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      cal_mode_r <= SMP_CAL_CFG_RESET[SMP_CAL_CFG_MODE];
      cal_observe_r <= SMP_CAL_CFG_RESET[SMP_CAL_CFG_OBSERVE_LSB+:8];
      cal_retries_r <= SMP_CAL_CFG_RESET[SMP_CAL_CFG_RETRIES_LSB+:4];
      cal_sticky_r <= 2'd0;
    end else begin
      if (wr_cfg && !refuse_cfg) begin
        cal_mode_r <= cfg_merged[SMP_CAL_CFG_MODE];
        cal_observe_r <= cfg_merged[SMP_CAL_CFG_OBSERVE_LSB+:8];
        cal_retries_r <= cfg_merged[SMP_CAL_CFG_RETRIES_LSB+:4];
      end
      cal_sticky_r <= (cal_sticky_r & ~sticky_clr) | sticky_set;
    end
  end

  // RESULTS
  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      last_link_r <= 7'd0;
      last_code_r <= SMP_CAL_NONE;
      last_border_r <= 3'd0;
      last_map_r <= 8'd0;
      last_age_min_r <= 12'd0;
      last_age_old_r <= 12'd0;
      last_restored_r <= 1'b0;
    end else begin
      if (cal_state_r == ST_LINK_END) begin
        last_link_r <= cal_link_r;
        last_code_r <= cal_code_r;
        last_border_r <= cal_border_r;
        last_map_r <= cal_map_r;
        last_age_min_r <= (cal_map_r != 8'd0) ? cal_ref_r : 12'd0;
        last_age_old_r <= (cal_map_r != 8'd0) ? cal_exp_r : 12'd0;
        last_restored_r <= restored;
      end
    end
  end

  // READ DATA
  wire [7:0] result_index = rbus_addr[7:0] - A_RESULT;
  wire result_hit = rbus_addr[9:8] == 2'd0 && rbus_addr[7:0] >= A_RESULT &&
      {24'd0, result_index} < SMP_NL;
  wire [6:0] result_link = result_index[6:0];
  wire [1:0] sel_word = rbus_addr[1:0];
  wire [383:0] result_padded = {{(384 - 3 * SMP_NL) {1'b0}}, cal_result_r};

  assign cfg_word = {12'd0, cal_retries_r, cal_observe_r, 7'd0, cal_mode_r};

  reg [31:0] rdata;
  always @(*) begin
    rdata = 32'd0;
    if (rbus_addr == A_CFG) begin
      rdata = cfg_word;
    end else if (rbus_addr == A_STATUS) begin
      rdata[SMP_CAL_STATUS_BUSY] = cal_busy;
      rdata[SMP_CAL_STATUS_LINK_LSB+:7] = cal_in_link ? cal_link_r : last_link_r;
      rdata[SMP_CAL_STATUS_STEP_LSB+:4] = cal_step_r;
    end else if (rbus_addr == A_STICKY) begin
      rdata[1:0] = cal_sticky_r;
    end else if (rbus_addr[9:2] == 8'd1) begin
      rdata = sel_padded[32*sel_word+:32];
    end else if (rbus_addr == A_LAST) begin
      rdata[SMP_CAL_LAST_LINK_LSB+:7] = last_link_r;
      rdata[SMP_CAL_LAST_RESULT_LSB+:3] = last_code_r;
      rdata[SMP_CAL_LAST_BORDER_LSB+:3] = last_border_r;
      rdata[SMP_CAL_LAST_WINDOW_LSB+:8] = last_map_r;
      rdata[SMP_CAL_LAST_RESTORED] = last_restored_r;
    end else if (rbus_addr == A_AGES) begin
      rdata[SMP_CAL_AGES_MIN_LSB+:12] = last_age_min_r;
      rdata[SMP_CAL_AGES_OLD_LSB+:12] = last_age_old_r;
    end else if (result_hit) begin
      rdata[2:0] = result_padded[3*result_link+:3];
    end
  end

  // OUTPUTS
  assign rbus_cal_rdata = rdata;
  assign rbus_cal_refuse = refuse;
  assign cal_irq = |cal_sticky_r;

  wire unused_merged = ^{cfg_merged[31:20], cfg_merged[7:1]};

endmodule
