// The ring testbench compiles the chip testbench a second time under other names, so that
// each chip has its own package state. Every file of the chip testbench takes its names from
// these macros, and dv/top/tb_smp_ring.sv redefines them before it includes the files again.
`ifndef SMP_TB_NAMES_SVH
`define SMP_TB_NAMES_SVH
`define SMP_TB_PKG smp_tb_pkg
`define SMP_TB_ENV_PKG smp_tb_env_pkg
`define SMP_TB_LINK smp_tb_link
`define SMP_TB_TXMON smp_tb_txmon
`define SMP_TB_ROMON smp_tb_romon
`define SMP_TB_TOP tb_smp_top
`endif
