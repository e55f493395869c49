// TIME BOUND TERMS
// Cycles that the engine can still spend in a run, taken from its registers,
// and the run bound of the specification in cycles. Every wait is at most
// WAIT_MAX + 1 cycles long and the rest of a step is one cycle per state.
localparam int unsigned WAIT_MAX = 11 * 16;
localparam int unsigned TAIL = 1 + (WAIT_MAX + 1) + 1;  // result, final pulse, link end
localparam int unsigned RESTORE_TAIL = 1 + (WAIT_MAX + 1);  // restore write, restore pulse

function automatic logic [31:0] count_from(input logic [NL-1:0] sel, input logic [6:0] first);
  logic [31:0] count;
  count = 32'd0;
  for (int j = 0; j < NL; j++) if (j >= int'(first) && sel[j]) count = count + 32'd1;
  return count;
endfunction

wire [31:0] bnd_link = 32'(cal_link_r);
wire [31:0] bnd_step = 32'(cal_step_r);
wire [31:0] bnd_try = 32'(cal_try_r);
wire [31:0] bnd_retries = 32'(cal_retries_r);
wire [31:0] bnd_observe = 32'(cal_observe_r);
wire [31:0] bnd_orbit = 32'(cfg_orbit_len);
wire bnd_in_link = cal_state_r >= ST_READY && cal_state_r <= ST_LINK_END;
wire bnd_timed_16 = cal_state_r == ST_READY || cal_state_r == ST_BUSY || cal_state_r == ST_FINAL ||
    cal_state_r == ST_RESTORE_WAIT;
wire [31:0] bnd_elapsed = 32'd11 * 32'(cal_xing_r) + 32'(cal_cyc_r);
wire [31:0] bnd_bcr_max = 32'd11 * (bnd_orbit + 32'd2);
wire [31:0] bnd_obs_max = 32'd11 * bnd_observe + VIEW_LAT - 32'd1;
wire [31:0] bnd_attempt = 32'd1 + (WAIT_MAX + 1) + (bnd_bcr_max + 1) + 32'd2 + (bnd_obs_max + 1) + 32'd1;
wire [31:0] bnd_per_link = (WAIT_MAX + 1) + 32'd16 * (bnd_retries + 32'd1) * bnd_attempt + TAIL +
    RESTORE_TAIL;
wire [31:0] bnd_attempts_after = (bnd_retries - bnd_try) + (32'd15 - bnd_step) * (bnd_retries + 32'd1);

// cycles left in the current attempt, the current state included
logic [31:0] bnd_attempt_left;
always_comb begin
  case (cal_state_r)
    ST_STEP: bnd_attempt_left = bnd_attempt;
    ST_BUSY: bnd_attempt_left = (WAIT_MAX - bnd_elapsed + 1) + (bnd_bcr_max + 1) + bnd_obs_max + 32'd4;
    ST_BCR: bnd_attempt_left = (bnd_bcr_max - bnd_elapsed + 1) + bnd_obs_max + 32'd4;
    ST_AGE: bnd_attempt_left = bnd_obs_max + 32'd4;
    ST_JUDGE: bnd_attempt_left = bnd_obs_max + 32'd3;
    ST_OBSERVE: bnd_attempt_left = (bnd_obs_max - bnd_elapsed + 1) + 32'd1;
    ST_SCAN: bnd_attempt_left = 32'd1;
    default: bnd_attempt_left = 32'd0;
  endcase
end

// cycles left on the current link
// Every state before the restore counts the restore as still to come.
logic [31:0] bnd_link_left;
always_comb begin
  case (cal_state_r)
    ST_READY:
    bnd_link_left = (WAIT_MAX - bnd_elapsed + 1) + 32'd16 * (bnd_retries + 32'd1) * bnd_attempt + TAIL +
        RESTORE_TAIL;
    ST_RESULT: bnd_link_left = TAIL + RESTORE_TAIL;
    ST_FINAL: bnd_link_left = (WAIT_MAX - bnd_elapsed + 1) + 32'd1 + RESTORE_TAIL;
    ST_RESTORE: bnd_link_left = RESTORE_TAIL + 32'd1;
    ST_RESTORE_WAIT: bnd_link_left = (WAIT_MAX - bnd_elapsed + 1) + 32'd1;
    ST_LINK_END: bnd_link_left = 32'd1;
    default: bnd_link_left = bnd_attempt_left + bnd_attempt * bnd_attempts_after + TAIL + RESTORE_TAIL;
  endcase
end

wire [31:0] bnd_links_after = count_from(cal_sel_r, cal_link_r + 7'd1);
wire [31:0] bnd_links_from = count_from(cal_sel_r, cal_link_r);
wire [31:0] bnd_left =
    cal_state_r == ST_SEEK ? ((cal_sel_r != '0) ? (NL - bnd_link) + bnd_per_link * bnd_links_from + 32'd1 : 32'd2) :
    cal_state_r == ST_END ? 32'd1 :
    bnd_in_link ? bnd_link_left + (NL - 32'd1 - bnd_link) + bnd_per_link * bnd_links_after + 32'd1 : 32'd0;
wire [31:0] bnd_run = 32'd11 * (count_from(cal_sel_r, 7'd0) * (32'd17 * (bnd_retries + 32'd1) *
                                (bnd_orbit + bnd_observe + 32'd20) + 32'd17) + 32'd2);

// GHOST STATE
// Busy cycles of the run before this one, and the indices of the last cycle.
logic [31:0] bnd_spent;
logic bnd_busy_q;
logic bnd_in_link_q;
logic [6:0] bnd_link_q;
logic [3:0] bnd_step_q;
logic [3:0] bnd_try_q;

always_ff @(posedge clk_sys or negedge rst_sys_n) begin
  if (!rst_sys_n) begin
    bnd_spent <= 32'd0;
    bnd_busy_q <= 1'b0;
    bnd_in_link_q <= 1'b0;
    bnd_link_q <= 7'd0;
    bnd_step_q <= 4'd0;
    bnd_try_q <= 4'd0;
  end else begin
    bnd_spent <= cal_busy ? bnd_spent + 32'd1 : 32'd0;
    bnd_busy_q <= cal_busy;
    bnd_in_link_q <= bnd_in_link;
    bnd_link_q <= cal_link_r;
    bnd_step_q <= cal_step_r;
    bnd_try_q <= cal_try_r;
  end
end

// PROPERTIES
// Every state code is used, so only the cycle count is checked.
wire bnd_state_ok = cal_cyc_r <= 4'd10;
wire bnd_wait_ok = (!bnd_timed_16 || bnd_elapsed <= WAIT_MAX) &&
    (cal_state_r != ST_BCR || bnd_elapsed <= bnd_bcr_max) &&
    (cal_state_r != ST_OBSERVE || bnd_elapsed <= bnd_obs_max);
wire bnd_index_ok = (cal_state_r != ST_SEEK || bnd_link < NL) &&
    (!bnd_in_link || (bnd_link < NL && cal_sel_r[bnd_link] && cal_try_r <= cal_retries_r));
wire bnd_link_forward = !(cal_busy && bnd_busy_q) || cal_link_r >= bnd_link_q;
wire bnd_step_forward = !(bnd_in_link && bnd_in_link_q && cal_link_r == bnd_link_q) ||
    {cal_step_r, cal_try_r} >= {bnd_step_q, bnd_try_q};
wire bnd_left_ok = !cal_busy || {1'b0, bnd_spent} + {1'b0, bnd_left} <= {1'b0, bnd_run};
