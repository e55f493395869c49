`timescale 1ns / 1ps
module tb_smp_rst_sync;

  localparam int ROUNDS = 50;

  logic clk;
  logic clk_en = 1'b1;
  logic rst_n_in = 1'b0;
  logic rst_n_out;

  initial begin
    clk = 1'b0;
    forever #1.5625 if (clk_en) clk = ~clk;
  end

  smp_rst_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic fail(input string reason);
    $display("FAIL: smp_rst_sync %s", reason);
    $fatal(1);
  endtask

  // WATCHDOG
  initial begin
    #(ROUNDS * 200.0);
    fail("watchdog");
  end

  initial begin
    repeat (3) @(posedge clk);
    if (rst_n_out !== 1'b0) fail("output released during reset");

    for (int round = 0; round < ROUNDS; round++) begin
      // RELEASE
      // Release at a random point between edges and count edges to the output.
      @(negedge clk);
      repeat ($urandom_range(0, 28)) #50ps;
      rst_n_in = 1'b1;
      for (int edges = 1; edges <= 4; edges++) begin
        @(posedge clk);
        #0.1;
        if (edges < 2 && rst_n_out !== 1'b0) fail($sformatf("released after %0d edge", edges));
        if (edges >= 2 && rst_n_out !== 1'b1)
          fail($sformatf("still in reset after %0d edges", edges));
      end
      repeat ($urandom_range(0, 5)) @(posedge clk);

      // ASSERTION
      // Stop the clock first in half of the rounds, so only the asynchronous path can act.
      @(negedge clk);
      if (round % 2 == 1) clk_en = 1'b0;
      #0.3;
      rst_n_in = 1'b0;
      #0.05;
      if (rst_n_out !== 1'b0) fail("assertion is not asynchronous");
      #2.0;
      clk_en = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      if (rst_n_out !== 1'b0) fail("output released while input held");
    end

    $display("PASS: smp_rst_sync");
    $finish;
  end

endmodule
