// Miter of the level-1 unit and its copy with mutant M042, proved equal by k-induction.
module smp_l1_m042_fv (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic tim_run,
    input logic tim_strobe,
    input logic tim_last,
    input logic [3:0] tim_phase,
    input logic [11:0] tim_bc,
    input logic tim_l1a,
    input logic tim_ecr,
    input logic [11:0] cfg_orbit_len,
    input logic [11:0] cfg_trig_age,
    input logic [9:0] rbus_addr,
    input logic [31:0] rbus_wdata,
    input logic [31:0] rbus_wmask,
    input logic rbus_l1_wr,
    input logic ro_tready
);

  localparam int OUT_W = 32 + 1 + 4 + 64 + 1 + 1 + 1;

  // RESET
  // The proof starts from reset, as the chip does, and reset is free later.
  logic started_r = 1'b0;
  always_ff @(posedge clk_sys) started_r <= 1'b1;

  wire rst_n = rst_sys_n && started_r;
  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  // BOTH COPIES
  // The sorter, multiplicity and link inputs only reach the record stage,
  // whose stand-in ignores them.
  `define SMP_M042_COPY(MODULE, INSTANCE, OUT) \
  MODULE #( \
      .NUM_BARREL(8), \
      .NUM_ENDCAP(16), \
      .XING_AW   (3) \
  ) INSTANCE ( \
      .clk_sys       (clk_sys), \
      .rst_sys_n     (rst_n), \
      .tim_run       (tim_run), \
      .tim_strobe    (tim_strobe), \
      .tim_last      (tim_last), \
      .tim_phase     (tim_phase), \
      .tim_bc        (tim_bc), \
      .tim_l1a       (tim_l1a), \
      .tim_ecr       (tim_ecr), \
      .cfg_orbit_len (cfg_orbit_len), \
      .cfg_trig_age  (cfg_trig_age), \
      .srt_top_rec_q ('0), \
      .mlt_count_q   ('0), \
      .dec_used_q    ('0), \
      .xch_used      ('0), \
      .rbus_addr     (rbus_addr), \
      .rbus_wdata    (rbus_wdata), \
      .rbus_wmask    (rbus_wmask), \
      .rbus_l1_wr    (rbus_l1_wr), \
      .rbus_l1_rdata (OUT[31:0]), \
      .rbus_l1_refuse(OUT[32]), \
      .l1_irq        (OUT[36:33]), \
      .ro_tdata      (OUT[100:37]), \
      .ro_tvalid     (OUT[101]), \
      .ro_tready     (ro_tready), \
      .ro_tlast      (OUT[102]), \
      .busy          (OUT[103]) \
  );

  `SMP_M042_COPY(smp_l1, u_gold, gold_out)
  `SMP_M042_COPY(smp_l1_m042, u_mutant, mutant_out)

  // SHARED STAND-INS
  // Every stand-in has its own free values, so the two copies are tied
  // together here. The record stage, the decoder and the data memory of the
  // mutant give the same values as those of the design.
  always_comb begin
    assume (u_gold.u_rec.free_data == u_mutant.u_rec.free_data);
    assume (u_gold.u_copy.g_col[0].u_dec.free_data == u_mutant.u_copy.g_col[0].u_dec.free_data);
    assume (u_gold.u_copy.g_col[0].u_dec.free_flags == u_mutant.u_copy.g_col[0].u_dec.free_flags);
    assume (u_gold.u_ro.u_data_ram.g_macro.g_col[0].g_64.u_macro.free_data ==
            u_mutant.u_ro.u_data_ram.g_macro.g_col[0].g_64.u_macro.free_data);
  end

  // STATE OF THE TWO COPIES
  // Registers with a reset, all but l1_ecc_wr_q
  `define SMP_M042_RESET_STATE(u) { \
      u.l1_on_q, u.l1_xing_q, u.l1_wrapped_q, u.l1_filled_q, \
      u.l1_lat_q, u.l1_win_q, u.l1_thr_q, u.l1_act_lat_q, u.l1_act_win_q, \
      u.l1_seen_q, u.l1_stored_q, u.l1_evn_q, u.l1_lost_q, u.l1_ovf_q, \
      u.l1_ovf_wr_q, u.l1_sticky_q, u.l1_busy_q, \
      u.l1_wr_ptr_q, u.l1_copy_ptr_q, u.l1_rd_ptr_q, u.l1_hflags_q, \
      u.l1_copy_next_q, u.l1_copy_q, u.l1_copy_rec_q, \
      u.l1_inj_q, u.l1_inj_pend_q, u.l1_par_pend_q, u.l1_inj_new_q, u.l1_par_new_q, \
      u.l1_last_xfer_q, u.l1_corr_cnt_q, u.l1_unc_cnt_q, u.l1_par_cnt_q, \
      u.l1_par_wr_q, u.l1_err_sticky_q, u.l1_addr_xing_q, u.l1_addr_word_q, \
      u.l1_addr_col_q, u.l1_addr_unc_q, \
      u.u_copy.l1_rd1_q, u.u_copy.l1_take1_q, u.u_copy.l1_rd2_q, \
      u.u_copy.l1_corr3_q, u.u_copy.l1_unc3_q, \
      u.u_ro.ro_valid_q, u.u_ro.ro_last_q, \
      u.u_ro.ro_fly_q, u.u_ro.ro_fly_kind_q, u.u_ro.ro_fly_beat_q, u.u_ro.ro_fly_last_q, \
      u.u_ro.ro_header_q, u.u_ro.ro_rec_q, u.u_ro.ro_beat_q, u.u_ro.ro_par_err_q \
  }

  // Registers without a reset
  `define SMP_M042_LOOSE_STATE(u) { \
      u.l1_bc_q, \
      u.l1_desc_q[0], u.l1_desc_q[1], u.l1_desc_q[2], u.l1_desc_q[3], \
      u.l1_desc_q[4], u.l1_desc_q[5], u.l1_desc_q[6], u.l1_desc_q[7], \
      u.u_copy.l1_step1_q, u.u_copy.l1_xing1_q, u.u_copy.l1_step2_q, u.u_copy.l1_xing2_q, \
      u.u_copy.l1_cw_q, u.u_copy.l1_xing3_q, u.u_copy.l1_word3_q, u.u_copy.l1_slot3_q, \
      u.u_ro.ro_data0_q, u.u_ro.ro_data1_q, u.u_ro.ro_data2_q \
  }

  // The registers without a reset power up alike in both copies. The mutant
  // changes a reset value only, and ro_tdata shows ro_data0_q even while
  // ro_tvalid is low.
  always_comb begin
    if (!started_r) assume (`SMP_M042_LOOSE_STATE(u_gold) == `SMP_M042_LOOSE_STATE(u_mutant));
  end

  // PROPERTIES
  // The write flags differ only in the cycle after a reset, where both
  // copies hold no error report, so a count held by the mutant flag would
  // have added zero.
  wire flags_differ = u_gold.l1_ecc_wr_q != u_mutant.l1_ecc_wr_q;
  wire no_report = u_gold.u_copy.l1_corr3_q == '0 && u_gold.u_copy.l1_unc3_q == '0;

  always_comb begin
    if (started_r) begin
      assert (gold_out == mutant_out);
      assert (`SMP_M042_RESET_STATE(u_gold) == `SMP_M042_RESET_STATE(u_mutant));
      assert (`SMP_M042_LOOSE_STATE(u_gold) == `SMP_M042_LOOSE_STATE(u_mutant));
      assert (!flags_differ || no_report);
    end
  end

endmodule
