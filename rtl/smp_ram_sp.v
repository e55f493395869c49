// Single-port RAM with registered read, built from fakeram macros above 4096 bits and for the spy shapes.
module smp_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter AW = 8
) (
    input clk,
    input ce,
    input we,
    input [AW-1:0] addr,
    input [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

  localparam integer FLOP_MAX_BITS = 4096;  // larger memories must be macros
  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam integer MACRO_W = 256;
  localparam integer MACRO_AW = (DEPTH <= 64) ? 6 : 8;
  localparam integer COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PAD_W = COLUMNS * MACRO_W - WIDTH;

  // Exact shapes with a macro of their own, the spy memories
  localparam SHAPE_256X64 = (DEPTH == 256) && (WIDTH == 64);
  localparam SHAPE_64X28 = (DEPTH == 64) && (WIDTH == 28);

  generate
    if (SHAPE_256X64 || SHAPE_64X28) begin : g_shape

      // SINGLE MACRO
      wire [AW-1:0] macro_addr = addr;

      if (SHAPE_256X64 && (AW == 8)) begin : g_256x64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .addr_in(macro_addr),
            .we_in  (we),
            .ce_in  (ce),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end else if (SHAPE_64X28 && (AW == 6)) begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .addr_in(macro_addr),
            .we_in  (we),
            .ce_in  (ce),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end else begin : g_aw_error
        $error("smp_ram_sp: AW must match the depth of the 256x64 and 64x28 shapes");
      end

    end else if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro

      // MACRO COLUMNS
      // The macro has no write mask, so the pad bits are written as zero and
      // never read.
      wire [MACRO_AW-1:0] macro_addr;
      wire [COLUMNS*MACRO_W-1:0] macro_wdata;
      wire [COLUMNS*MACRO_W-1:0] macro_rdata;
      genvar c;

      if (DEPTH > 256) begin : g_depth_error
        $error("smp_ram_sp: DEPTH over 256 is not supported by fakeram7_256x256");
      end

      if (AW >= MACRO_AW) begin : g_addr_trunc
        assign macro_addr = addr[MACRO_AW-1:0];
      end else begin : g_addr_ext
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
      end

      assign macro_wdata[WIDTH-1:0] = wdata;
      if (PAD_W > 0) begin : g_pad
        assign macro_wdata[COLUMNS*MACRO_W-1:WIDTH] = {PAD_W{1'b0}};
      end

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .addr_in(macro_addr),
              .we_in  (we),
              .ce_in  (ce),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata[c*MACRO_W+:MACRO_W])
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .addr_in(macro_addr),
              .we_in  (we),
              .ce_in  (ce),
              .wd_in  (macro_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata[c*MACRO_W+:MACRO_W])
          );
        end
      end

      assign rdata = macro_rdata[WIDTH-1:0];

    end else begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] ram_mem_r[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_r;

      always @(posedge clk) begin
        if (ce && we) begin
          ram_mem_r[addr] <= wdata;
        end
        if (ce && !we) begin
          ram_rdata_r <= ram_mem_r[addr];
        end
      end

      assign rdata = ram_rdata_r;

    end
  endgenerate

endmodule
