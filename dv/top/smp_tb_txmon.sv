`timescale 1ps / 1fs
`include "smp_tb_names.svh"
/* verilator lint_off BLKSEQ */
// Monitor and logger of both TX ports.
module `SMP_TB_TXMON (
    input logic        clk_sys,
    input logic        rst_sys_n,
    input logic [63:0] tx0_data,
    input logic        tx0_sof,
    input logic [63:0] tx1_data,
    input logic        tx1_sof,
    /* verilator lint_off UNUSEDSIGNAL */
    // the readout is logged and checked by smp_tb_romon
    input logic [63:0] ro_tdata,
    input logic        ro_tvalid,
    input logic        ro_tlast,
    input logic        busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        irq,
    input logic        apb_pready
);
  import `SMP_TB_PKG::*;

  localparam int WORDS = 11;

  int count;
  longint sof_edge;
  logic [63:0] words0[WORDS];
  logic [63:0] words1[WORDS];
  int reported;

  bit reset_seen;  // the output registers hold random values until the first reset

  initial count = -1;

  function automatic void monitor_error(string text);
    if (reported < 20) tb_error(text);
    reported++;
  endfunction

  // Outputs are registered at the rising edge, so they are sampled at the falling edge.
  always @(negedge clk_sys) begin
    string line;
    logic [2*WORDS*64-1:0] kept;
    if (!rst_sys_n) begin
      reset_seen = 1'b1;
      if (tx0_data != 0 || tx1_data != 0 || tx0_sof || tx1_sof)
        monitor_error("TX outputs not zero in reset");
      if (irq) monitor_error("irq high in reset");
      if (apb_pready) monitor_error("PREADY high in reset");
      if (count >= 0 && tx_fd != 0) $fwrite(tx_fd, "txcut %0d %0d\n", now_fs(), sys_edge);
      count = -1;
    end else if (reset_seen) begin
      if (tx0_sof !== tx1_sof) monitor_error("tx0_sof and tx1_sof differ");
      if (tx0_sof && !tx_timing_run) monitor_error("TX frame before the first BCR");
      if (tx0_sof) begin
        if (count >= 0) monitor_error($sformatf("tx0_sof at word %0d of a frame", count));
        count = 0;
        sof_edge = sys_edge;
      end else if (count < 0 && (tx0_data != 0 || tx1_data != 0)) begin
        monitor_error("TX data outside a frame");
      end
      if (count >= 0) begin
        words0[count] = tx0_data;
        words1[count] = tx1_data;
        count++;
        if (count == WORDS) begin
          line = $sformatf("tx %0d %0d", sys_edge_fs(sof_edge), sof_edge);
          for (int w = 0; w < WORDS; w++) line = {line, $sformatf(" %016h", words0[w])};
          for (int w = 0; w < WORDS; w++) line = {line, $sformatf(" %016h", words1[w])};
          if (tx_fd != 0) $fwrite(tx_fd, "%s\n", line);
          tx_last_edge = sof_edge;
          tx_last_map = {words1[2], words1[1]};
          tx_last_bcid = int'(words0[8][11:0]);
          tx_frames++;
          if (`SMP_TB_ENV_PKG::smp_tb_env::tx_keep) begin
            for (int w = 0; w < WORDS; w++) begin
              kept[64*w+:64] = words0[w];
              kept[64*(WORDS+w)+:64] = words1[w];
            end
            `SMP_TB_ENV_PKG::smp_tb_env::tx_kept_edge.push_back(sof_edge);
            `SMP_TB_ENV_PKG::smp_tb_env::tx_kept_words.push_back(kept);
          end
          count = -1;
        end
      end
    end
  end

endmodule
