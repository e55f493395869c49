`timescale 1ns / 1ps
module tb_smp_sync;

  localparam int WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'b1010;
  localparam int CYCLES = 2000;

  logic clk;
  logic rst_n = 1'b0;
  logic [WIDTH-1:0] sync_d = '0;
  logic [WIDTH-1:0] sync_q;
  logic [WIDTH-1:0] previous;
  int errors = 0;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1.1 clk = ~clk;
  end

  smp_sync #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(sync_d),
      .sync_q(sync_q)
  );

  task automatic fail(input string reason);
    $display("FAIL: smp_sync %s", reason);
    $fatal(1);
  endtask

  // WATCHDOG
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > 3 * CYCLES) fail("watchdog");
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    #0.3;
    if (sync_q !== RESET_VALUE) fail("wrong value in reset");
    rst_n = 1'b1;

    // LATENCY
    // A value sampled at one edge must appear just after the next edge.
    previous = RESET_VALUE;
    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      sync_d = WIDTH'($urandom);
      @(posedge clk);
      #0.2;
      if (sync_q !== previous) begin
        errors++;
        if (errors < 5) $display("cycle %0d: sync_q %h, expected %h", i, sync_q, previous);
      end
      previous = sync_d;
    end
    if (errors != 0) fail($sformatf("%0d latency mismatches", errors));

    // ASYNCHRONOUS RESET
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    #0.1;
    if (sync_q !== RESET_VALUE) fail("reset is not asynchronous");
    @(posedge clk);
    #0.2;
    if (sync_q !== RESET_VALUE) fail("reset value not held");

    $display("PASS: smp_sync");
    $finish;
  end

endmodule
