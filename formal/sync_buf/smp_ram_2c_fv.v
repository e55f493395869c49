// Port-only stand-in for smp_ram_2c: returns the write address, any write enable and the read address instead of data.
module smp_ram_2c #(
    parameter DEPTH = 8,
    parameter WIDTH = 57,
    parameter AW = 3
) (
    input wr_clk,
    input [AW-1:0] wr_addr,
    input [WIDTH-1:0] wr_bit_en,
    input [WIDTH-1:0] wr_data,
    input [AW-1:0] rd_addr,
    output [WIDTH-1:0] rd_data
);

  assign rd_data = {{(WIDTH - 2 * AW - 1) {1'b0}}, rd_addr, |wr_bit_en, wr_addr};

endmodule
