`timescale 1ps / 1fs
// Signals of the system clock domain that the test environment drives and samples.
// Lint does not see the reads made through the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface smp_tb_if (
    input logic clk_sys
);
  logic rst_sys_n;
  logic [15:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [62:0] xl_rx_data;  // exchange inputs of a chip alone
  logic [62:0] xu_rx_data;
endinterface
