`timescale 1ns / 1ps
module tb_smp_ram_2c;

  localparam int DEPTH = 8;
  localparam int WIDTH = 89;
  localparam int AW = 3;
  localparam int WRITES = 4000;

  logic wr_clk;
  logic rd_clk;
  logic [AW-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_bit_en = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] known = '0;
  int reads;
  int errors = 0;
  bit writing = 1'b1;

  initial begin
    wr_clk = 1'b0;
    forever #1.5625 wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    forever #1.13635 rd_clk = ~rd_clk;
  end

  smp_ram_2c #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_dut (
      .wr_clk   (wr_clk),
      .wr_addr  (wr_addr),
      .wr_bit_en(wr_bit_en),
      .wr_data  (wr_data),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data)
  );

  task automatic fail(input string reason);
    $display("FAIL: smp_ram_2c %s", reason);
    $fatal(1);
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom});
  endfunction

  // Distance of the present time from the nearest write edge, in ns.
  function automatic real write_edge_distance();
    real phase;
    phase = $realtime - 3.125 * $floor($realtime / 3.125);
    return (phase > 1.5625) ? phase - 1.5625 : 1.5625 - phase;
  endfunction

  // WATCHDOG
  initial begin
    #(WRITES * 10.0);
    fail("watchdog");
  end

  // WRITE SIDE
  // Every word is first written whole, then in random fields.
  initial begin
    for (int i = 0; i < DEPTH; i++) begin
      @(negedge wr_clk);
      wr_addr   = AW'(i);
      wr_bit_en = '1;
      wr_data   = random_word();
      @(posedge wr_clk);
      shadow[i] = wr_data;
      known[i]  = 1'b1;
    end
    for (int i = 0; i < WRITES; i++) begin
      @(negedge wr_clk);
      wr_addr   = AW'($urandom_range(0, DEPTH - 1));
      wr_bit_en = (i % 3 == 0) ? '0 : random_word() & random_word();
      wr_data   = random_word();
      @(posedge wr_clk);
      shadow[wr_addr] = (shadow[wr_addr] & ~wr_bit_en) | (wr_data & wr_bit_en);
    end
    @(negedge wr_clk);
    wr_bit_en = '0;
    writing   = 1'b0;
  end

  // READ SIDE
  // Read away from the write edge, as the pointer distance guarantees in use.
  initial begin
    rd_addr = '0;
    reads   = 0;
    wait (&known);
    forever begin
      @(posedge rd_clk);
      repeat ($urandom_range(0, 16)) #50ps;
      rd_addr = AW'($urandom_range(0, DEPTH - 1));
      #0.1;
      if (write_edge_distance() > 0.05) begin
        if (rd_data !== shadow[rd_addr]) begin
          errors++;
          if (errors < 5)
            $display("word %0d: read %h, expected %h", rd_addr, rd_data, shadow[rd_addr]);
        end
        reads++;
      end
    end
  end

  initial begin
    wait (!writing);
    repeat (4) @(posedge rd_clk);
    if (errors != 0) fail($sformatf("%0d read mismatches", errors));
    if (reads < WRITES) fail($sformatf("only %0d reads", reads));
    $display("PASS: smp_ram_2c");
    $finish;
  end

endmodule
