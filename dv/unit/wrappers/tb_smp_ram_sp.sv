`timescale 1ns / 1ps
module tb_smp_ram_sp;

  localparam int OPS = 6000;

  logic clk;
  int   cycle;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #1.13635 clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("FAIL: smp_ram_sp %s", reason);
    $fatal(1);
  endtask

  // WATCHDOG
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > 4 * OPS) fail("watchdog");
    end
  end

  // PORTS
  // Instance a is two full macro columns, b is two columns with pad bits,
  // c stays in flops, d is two columns of the 64-word macro, and e and f are
  // the shapes with a macro of their own.
  logic ce = 1'b0;
  logic we = 1'b0;
  logic [7:0] addr = '0;
  logic [511:0] wdata = '0;
  logic [511:0] rdata_a;
  logic [299:0] rdata_b;
  logic [31:0] rdata_c;
  logic [319:0] rdata_d;
  logic [63:0] rdata_e;
  logic [27:0] rdata_f;

  smp_ram_sp #(
      .DEPTH(128),
      .WIDTH(512),
      .AW   (7)
  ) u_ram_a (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[6:0]),
      .wdata(wdata),
      .rdata(rdata_a)
  );

  smp_ram_sp #(
      .DEPTH(256),
      .WIDTH(300),
      .AW   (8)
  ) u_ram_b (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata[299:0]),
      .rdata(rdata_b)
  );

  smp_ram_sp #(
      .DEPTH(16),
      .WIDTH(32),
      .AW   (4)
  ) u_ram_c (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[3:0]),
      .wdata(wdata[31:0]),
      .rdata(rdata_c)
  );

  smp_ram_sp #(
      .DEPTH(48),
      .WIDTH(320),
      .AW   (6)
  ) u_ram_d (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[319:0]),
      .rdata(rdata_d)
  );

  smp_ram_sp #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_ram_e (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata[63:0]),
      .rdata(rdata_e)
  );

  smp_ram_sp #(
      .DEPTH(64),
      .WIDTH(28),
      .AW   (6)
  ) u_ram_f (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[27:0]),
      .rdata(rdata_f)
  );

  // Hierarchical references fail the build if the expected structure is missing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire macro_a_last = u_ram_a.g_macro.g_col[1].g_256.u_macro.clk;
  wire macro_b_last = u_ram_b.g_macro.g_col[1].g_256.u_macro.clk;
  wire flops_c = u_ram_c.g_flop.ram_rdata_r[0];
  wire macro_d_last = u_ram_d.g_macro.g_col[1].g_64.u_macro.clk;
  wire macro_e = u_ram_e.g_shape.g_256x64.u_macro.clk;
  wire macro_f = u_ram_f.g_shape.g_64x28.u_macro.clk;
  /* verilator lint_on UNUSEDSIGNAL */

  // SHADOW MEMORIES
  logic [511:0] shadow_a[128];
  logic [299:0] shadow_b[256];
  logic [31:0] shadow_c[16];
  logic [319:0] shadow_d[64];
  logic [255:0] known_b = '0;
  logic [63:0] known_d = '0;
  logic [63:0] shadow_e[256];
  logic [27:0] shadow_f[64];
  logic [255:0] known_e = '0;
  logic [63:0] known_f = '0;

  function automatic logic [511:0] random_word();
    logic [511:0] word;
    for (int i = 0; i < 16; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  task automatic check_read(input logic [7:0] read_addr);
    if (rdata_a !== shadow_a[read_addr[6:0]]) begin
      errors++;
      if (errors < 5) $display("a[%0d]: read %h", read_addr[6:0], rdata_a);
    end
    if (known_b[read_addr] && rdata_b !== shadow_b[read_addr]) begin
      errors++;
      if (errors < 5) $display("b[%0d]: read %h", read_addr, rdata_b);
    end
    if (known_d[read_addr[5:0]] && rdata_d !== shadow_d[read_addr[5:0]]) begin
      errors++;
      if (errors < 5) $display("d[%0d]: read %h", read_addr[5:0], rdata_d);
    end
    if (known_e[read_addr] && rdata_e !== shadow_e[read_addr]) begin
      errors++;
      if (errors < 5) $display("e[%0d]: read %h", read_addr, rdata_e);
    end
    if (known_f[read_addr[5:0]] && rdata_f !== shadow_f[read_addr[5:0]]) begin
      errors++;
      if (errors < 5) $display("f[%0d]: read %h", read_addr[5:0], rdata_f);
    end
    if (rdata_c !== shadow_c[read_addr[3:0]]) begin
      errors++;
      if (errors < 5) $display("c[%0d]: read %h", read_addr[3:0], rdata_c);
    end
  endtask

  initial begin
    logic read_pending;
    logic [7:0] read_addr;
    int reads;
    read_pending = 1'b0;
    read_addr = '0;
    reads = 0;

    // FILL
    for (int i = 0; i < 128; i++) begin
      @(negedge clk);
      ce = 1'b1;
      we = 1'b1;
      addr = 8'(i);
      wdata = random_word();
      shadow_a[i] = wdata;
      shadow_b[i] = wdata[299:0];
      known_b[i] = 1'b1;
      shadow_c[i%16] = wdata[31:0];
      shadow_d[i%64] = wdata[319:0];
      known_d[i%64] = 1'b1;
      shadow_e[i] = wdata[63:0];
      known_e[i] = 1'b1;
      shadow_f[i%64] = wdata[27:0];
      known_f[i%64] = 1'b1;
    end

    // RANDOM TRAFFIC
    // Data is checked exactly one cycle after each read.
    for (int i = 0; i < OPS; i++) begin
      @(negedge clk);
      if (read_pending) begin
        check_read(read_addr);
        reads++;
      end
      ce = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 2) == 0);
      addr = (i % 2 == 0) ? 8'($urandom_range(0, 127)) : 8'($urandom);
      wdata = random_word();
      read_pending = ce && !we;
      read_addr = addr;
      if (ce && we) begin
        shadow_a[addr[6:0]] = wdata;
        shadow_b[addr] = wdata[299:0];
        known_b[addr] = 1'b1;
        shadow_c[addr[3:0]] = wdata[31:0];
        shadow_d[addr[5:0]] = wdata[319:0];
        known_d[addr[5:0]] = 1'b1;
        shadow_e[addr] = wdata[63:0];
        known_e[addr] = 1'b1;
        shadow_f[addr[5:0]] = wdata[27:0];
        known_f[addr[5:0]] = 1'b1;
      end
    end
    @(negedge clk);
    if (read_pending) check_read(read_addr);
    ce = 1'b0;

    if (errors != 0) fail($sformatf("%0d read mismatches", errors));
    if (reads < OPS / 3) fail($sformatf("only %0d reads", reads));
    $display("PASS: smp_ram_sp");
    $finish;
  end

endmodule
