`timescale 1ps / 1fs

// SECOND CHIP
// The chip testbench again, under other names so that it keeps its own package state. Its
// binds are left out, because those of the first chip reach both DUTs.
`include "smp_tb_names.svh"
`define SMP_TB_PEER
`undef SMP_TB_PKG
`undef SMP_TB_ENV_PKG
`undef SMP_TB_LINK
`undef SMP_TB_TXMON
`undef SMP_TB_ROMON
`undef SMP_TB_TOP
`define SMP_TB_PKG smp_tb_peer_pkg
`define SMP_TB_ENV_PKG smp_tb_peer_env_pkg
`define SMP_TB_LINK smp_tb_peer_link
`define SMP_TB_TXMON smp_tb_peer_txmon
`define SMP_TB_ROMON smp_tb_peer_romon
`define SMP_TB_TOP tb_smp_peer
`include "smp_tb_pkg.sv"
`include "smp_tb_env_pkg.sv"
`include "smp_tb_link.sv"
`include "smp_tb_txmon.sv"
`include "smp_tb_romon.sv"
`include "tb_smp_top.sv"
`undef SMP_TB_PEER
`undef SMP_TB_PKG
`undef SMP_TB_ENV_PKG
`undef SMP_TB_LINK
`undef SMP_TB_TXMON
`undef SMP_TB_ROMON
`undef SMP_TB_TOP
`define SMP_TB_PKG smp_tb_pkg
`define SMP_TB_ENV_PKG smp_tb_env_pkg
`define SMP_TB_LINK smp_tb_link
`define SMP_TB_TXMON smp_tb_txmon
`define SMP_TB_ROMON smp_tb_romon
`define SMP_TB_TOP tb_smp_top

/* verilator lint_off BLKSEQ */
// Two chips whose exchange ports form a ring through a board model.
module tb_smp_ring #(
    parameter int NUM_BARREL = 8,
    parameter int NUM_ENDCAP = 16
);
  import smp_tb_ring_pkg::*;

  logic [62:0] tx[2][2];  // chip, end (0 lower, 1 upper)
  logic [62:0] rx[2][2];

  // CHIPS
  // Both clocks are made by the same formula from time zero, so every clk_sys edge of one
  // chip falls at the same femtosecond as that of the other.
  tb_smp_top #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .CHIP      (0)
  ) u_chip0 (
      .ring_xl_tx(tx[0][0]),
      .ring_xu_tx(tx[0][1]),
      .ring_xl_rx(rx[0][0]),
      .ring_xu_rx(rx[0][1])
  );

  tb_smp_peer #(
      .NUM_BARREL(NUM_BARREL),
      .NUM_ENDCAP(NUM_ENDCAP),
      .CHIP      (1)
  ) u_chip1 (
      .ring_xl_tx(tx[1][0]),
      .ring_xu_tx(tx[1][1]),
      .ring_xl_rx(rx[1][0]),
      .ring_xu_rx(rx[1][1])
  );

  // BOARD
  // Each input of chip c takes a port of the other chip through a transport delay just under
  // two clk_sys periods, so a word launched at edge 1 is captured at edge 3. The delay is a
  // queue of timed changes, because an intra-assignment delay keeps only the last change in
  // flight and both groups of a word are in flight at once.
  for (genvar c = 0; c < 2; c++) begin : g_chip
    for (genvar x = 0; x < 2; x++) begin : g_end
      logic [62:0] line;
      logic [62:0] delayed;
      longint due[$];
      logic [62:0] value[$];
      event pushed;

      always_comb begin
        if (open_end[c][x]) line = '0;
        else if (cable == CABLE_RING) line = tx[1-c][1-x];
        else line = tx[1-c][x];
      end

      always @(line) begin
        due.push_back(smp_tb_pkg::now_fs() + BOARD_FS);
        value.push_back(line);
        ->pushed;
      end

      initial begin
        longint now;
        delayed = '0;
        forever begin
          if (due.size() == 0) @(pushed);
          now = smp_tb_pkg::now_fs();
          /* verilator lint_off ZERODLY */
          if (due[0] > now) #((due[0] - now) / 1000.0);
          /* verilator lint_on ZERODLY */
          delayed = value.pop_front();
          void'(due.pop_front());
        end
      end

      assign rx[c][x] = delayed ^ flip[c][x];
    end
  end

endmodule
