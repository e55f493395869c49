`ifndef SMP_TB_RING_PKG_SVH
`define SMP_TB_RING_PKG_SVH
// State that the two chips of the ring testbench share: the board settings and the
// meeting points of their test sequences. Only one copy is compiled.
package smp_tb_ring_pkg;

  // BOARD
  // Only the ring testbench reads these, a chip alone leaves them unused.
  /* verilator lint_off UNUSEDSIGNAL */
  localparam longint BOARD_FS = 64'd4_445_454;  // two clk_sys periods less 0.1 ns
  localparam int CABLE_RING = 0;  // upper port of each chip to the lower port of the other
  localparam int CABLE_SAME = 1;  // upper ports together, lower ports together
  int cable = CABLE_RING;
  bit open_end[2][2];  // chip, end: no neighbour, the input reads zero
  bit [62:0] flip[2][2];  // chip, end: bits inverted on the wires into that port
  /* verilator lint_on UNUSEDSIGNAL */

  // MEETING POINTS
  longint ring_seed;
  int meet_count[2];
  longint meet_edge[2];
  int shared[2][16];  // values that one chip hands to the other at a meeting point
  bit chip_done[2];
  int chip_errors[2];

endpackage
`endif
