`timescale 1ps / 1fs
`include "smp_tb_names.svh"
package `SMP_TB_ENV_PKG;
  import `SMP_TB_PKG::*;
  import smp_tb_ring_pkg::*;

  // Test environment: register access, alignment procedure and tests. It is a class
  // so that Verilator compiles its tasks as functions instead of inlining every call.
  /* verilator lint_off DECLFILENAME */
  class smp_tb_env;
    virtual smp_tb_if vif;
    longint unsigned rng_state;
    int apb_wait_limit = 64;  // access cycles before a transfer is declared hung

    function new(virtual smp_tb_if tb_if);
      vif = tb_if;
      rng_state = mix64(seed);
    endfunction

    // TIME
    task wait_until_fs(longint t_fs);
      longint now;
      now = now_fs();
      /* verilator lint_off ZERODLY */
      if (t_fs > now) #((t_fs - now) / 1000.0);
      /* verilator lint_on ZERODLY */
    endtask

    task wait_xings(int n);
      repeat (n * 11) @(posedge vif.clk_sys);
    endtask

    // Waits for the rising edge that starts cycle n of a crossing.
    task wait_cycle(int n);
      @(posedge vif.clk_sys);
      while ((sys_edge - longint'(ttc_shift)) % CYC != longint'(n)) @(posedge vif.clk_sys);
    endtask

    function int tb_rand(int range);
      rng_state = mix64(rng_state + seed);
      return int'(rng_state % longint'(range));
    endfunction

    // APB4 MASTER, one transfer at a time. The setup phase is the cycle that starts at the next
    // edge, or at the current one when called on an edge, and the log names that edge.
    task apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
      int waited;
      longint setup;
      if (now_fs() != sys_edge_fs(sys_edge)) @(posedge vif.clk_sys);
      setup = sys_edge;
      vif.apb_psel <= 1'b1;
      vif.apb_penable <= 1'b0;
      vif.apb_pwrite <= write;
      vif.apb_paddr <= addr;
      vif.apb_pwdata <= write ? wdata : 32'(mix64(longint'(sys_edge)));
      vif.apb_pstrb <= write ? strb : 4'b0000;
      vif.apb_pprot <= 3'(sys_edge);
      @(posedge vif.clk_sys);
      vif.apb_penable <= 1'b1;
      waited = 0;
      forever begin
        @(negedge vif.clk_sys);
        if (vif.apb_pready) break;
        waited++;
        if (waited > apb_wait_limit) begin
          tb_error($sformatf("APB transfer to %04h never completed", addr));
          break;
        end
        @(posedge vif.clk_sys);
      end
      rdata  = write ? wdata : vif.apb_prdata;
      slverr = vif.apb_pslverr;
      @(posedge vif.clk_sys);
      vif.apb_psel <= 1'b0;
      vif.apb_penable <= 1'b0;
      log_line($sformatf("apb %0d %0d %s %04h %08h %1h %0d %0d", now_fs(), sys_edge, write ? "w" : "r",
                         addr, rdata, write ? strb : 4'h0, slverr, setup));
    endtask

    // Register words are read whole and only some of their fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    `include "smp_tb_regs.svh"
    `include "smp_tb_calib.svh"
    `include "smp_tb_cal_tests.svh"
    `include "smp_tb_cal_wait.svh"
    `include "smp_tb_recal.svh"
    `include "smp_tb_cal_wrap.svh"
    `include "smp_tb_meta_tests.svh"
    `include "smp_tb_meet_timing.svh"
    `include "smp_tb_meet_link.svh"
    `include "smp_tb_ecc.svh"
    `include "smp_tb_prbs.svh"
    `include "smp_tb_iso.svh"
    `include "smp_tb_xchg.svh"
    `include "smp_tb_spy.svh"
    `include "smp_tb_tests.svh"
    `include "smp_tb_rate.svh"
    `include "smp_tb_sysreset.svh"
    /* verilator lint_on UNUSEDSIGNAL */
  endclass

endpackage
