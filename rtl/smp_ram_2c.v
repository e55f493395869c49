// Flip-flop RAM with per-bit write enable, read asynchronously from another clock domain.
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

  // STORAGE
  // The words are named ram2c_word_r so that the SDC can find the crossing
  // paths. They have no reset because they hold data only.
  wire [WIDTH-1:0] ram_word[0:DEPTH-1];

  genvar w;
  generate
    for (w = 0; w < DEPTH; w = w + 1) begin : g_word
      localparam [AW-1:0] WORD_ADDR = w;
      reg [WIDTH-1:0] ram2c_word_r;

      always @(posedge wr_clk) begin
        if (wr_addr == WORD_ADDR) begin
          ram2c_word_r <= (ram2c_word_r & ~wr_bit_en) | (wr_data & wr_bit_en);
        end
      end

      assign ram_word[w] = ram2c_word_r;
    end
  endgenerate

  // READ MUX
  // Keep this a plain multiplexer: its paths into the reading domain carry a
  // max-delay exception in the SDC.
  assign rd_data = ram_word[rd_addr];

endmodule
