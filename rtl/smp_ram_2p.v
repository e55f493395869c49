// Two-port register file with one write and one registered read port on one clock.
module smp_ram_2p #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW = 6
) (
    input clk,
    input ren,
    input [AW-1:0] raddr,
    output [WIDTH-1:0] rdata,
    input wen,
    input [AW-1:0] waddr,
    input [WIDTH-1:0] wdata,
    input [WIDTH-1:0] wmask
);

  // SHAPE
  // Up to four words take less area in flops than the smallest macro, which
  // is 82 um2 before its halo. Otherwise the smallest macro that holds
  // DEPTH x WIDTH is taken.
  localparam FLOPS = DEPTH <= 4;
  localparam MACRO_32X46 = !FLOPS && (DEPTH <= 32) && (WIDTH <= 46);
  localparam MACRO_64X64 = !MACRO_32X46 && (DEPTH <= 64) && (WIDTH <= 64);
  localparam MACRO_128X64 = !MACRO_32X46 && !MACRO_64X64 && (DEPTH <= 128) && (WIDTH <= 64);
  localparam integer MACRO_AW = FLOPS ? AW : MACRO_32X46 ? 5 : MACRO_64X64 ? 6 : 7;
  localparam integer MACRO_W = FLOPS ? WIDTH : MACRO_32X46 ? 46 : 64;
  localparam integer PAD_W = MACRO_W - WIDTH;

  wire [MACRO_AW-1:0] macro_raddr;
  wire [MACRO_AW-1:0] macro_waddr;
  wire [ MACRO_W-1:0] macro_wdata;
  wire [ MACRO_W-1:0] macro_wmask;
  wire [ MACRO_W-1:0] macro_rdata;

  generate
    if (!FLOPS && !MACRO_32X46 && !MACRO_64X64 && !MACRO_128X64) begin : g_shape_error
      $error("smp_ram_2p: no fakeregfile macro holds this DEPTH and WIDTH");
    end

    if (AW >= MACRO_AW) begin : g_addr_trunc
      assign macro_raddr = raddr[MACRO_AW-1:0];
      assign macro_waddr = waddr[MACRO_AW-1:0];
    end else begin : g_addr_ext
      assign macro_raddr = {{(MACRO_AW - AW) {1'b0}}, raddr};
      assign macro_waddr = {{(MACRO_AW - AW) {1'b0}}, waddr};
    end

    // The pad bits are never written and never read.
    if (PAD_W > 0) begin : g_pad
      assign macro_wdata = {{PAD_W{1'b0}}, wdata};
      assign macro_wmask = {{PAD_W{1'b0}}, wmask};
    end else begin : g_full
      assign macro_wdata = wdata;
      assign macro_wmask = wmask;
    end

    // FLOP ARRAY
    // Same timing as a macro. A read outside DEPTH returns zero.
    if (FLOPS) begin : g_flops
      reg [MACRO_W-1:0] ram_word_q[0:DEPTH-1];
      reg [MACRO_W-1:0] ram_rdata_q;
      integer word;

      always @(posedge clk) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          if (wen && (macro_waddr == word[MACRO_AW-1:0]))
            ram_word_q[word] <= (ram_word_q[word] & ~macro_wmask) | (macro_wdata & macro_wmask);
        end

        if (ren) begin
          ram_rdata_q <= {MACRO_W{1'b0}};
          for (word = 0; word < DEPTH; word = word + 1) begin
            if (macro_raddr == word[MACRO_AW-1:0]) ram_rdata_q <= ram_word_q[word];
          end
        end
      end

      assign macro_rdata = ram_rdata_q;

    // MACRO
    // Both clocks of the macro take the one clock.
    end else if (MACRO_32X46) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (macro_raddr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata),
          .wmask_in (macro_wmask)
      );
    end else if (MACRO_64X64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (macro_raddr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata),
          .wmask_in (macro_wmask)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (macro_raddr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata),
          .wmask_in (macro_wmask)
      );
    end
  endgenerate

  assign rdata = macro_rdata[WIDTH-1:0];

endmodule
