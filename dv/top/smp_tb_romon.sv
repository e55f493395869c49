`timescale 1ps / 1fs
/* verilator lint_off BLKSEQ */
// Logger of the level-1 ports: TTC pulses, readout beats, busy and the system reset.
module smp_tb_romon (
    input logic        clk_sys,
    input logic        rst_sys_n,
    input logic        ttc_l1a,
    input logic        ttc_ecr,
    input logic [63:0] ro_tdata,
    input logic        ro_tvalid,
    input logic        ro_tready,
    input logic        ro_tlast,
    input logic        busy
);
  import smp_tb_pkg::*;

  int fd;
  int level_rst;
  int level_busy;
  longint last_cycle;
  longint beats;
  longint events;

  initial begin
    string dir;
    dir = "build/verif/run";
    void'($value$plusargs("logdir=%s", dir));
    fd = $fopen({dir, "/ro.log"}, "w");
    if (fd == 0) $display("SIM-FAIL: cannot open ro.log in %s", dir);
    level_rst = -1;
    level_busy = -1;
    last_cycle = -1;
  end

  // TTC pulses are driven at the falling edge and sampled here as the DUT samples them,
  // at the rising edge that ends their cycle.
  always @(posedge clk_sys) begin
    if (sys_edge > 0) begin
      if (ttc_l1a) $fwrite(fd, "l1a %0d\n", sys_edge - 1);
      if (ttc_ecr) $fwrite(fd, "ecr %0d\n", sys_edge - 1);
    end
  end

  // Registered outputs and ro_tready are stable at the falling edge. The clock starts
  // low, so the falling edge at time zero is skipped.
  always @(negedge clk_sys) begin
    if (sys_edge > 0) sample();
  end

  function automatic void sample();
    if (int'(rst_sys_n) != level_rst) begin
      level_rst = int'(rst_sys_n);
      $fwrite(fd, "rst %0d %0d\n", sys_edge, level_rst);
    end
    if (int'(busy) != level_busy) begin
      level_busy = int'(busy);
      $fwrite(fd, "busy %0d %0d\n", sys_edge, level_busy);
    end
    if (rst_sys_n && ro_tvalid && ro_tready) begin
      $fwrite(fd, "beat %0d %016h %0d\n", sys_edge, ro_tdata, ro_tlast);
      beats++;
      if (ro_tlast) events++;
    end
    last_cycle = sys_edge;
  endfunction

  final begin
    $fwrite(fd, "end %0d\n", last_cycle);
    $fclose(fd);
  end

endmodule
