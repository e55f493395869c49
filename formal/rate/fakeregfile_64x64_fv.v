// Register file stand-in for the proof, holding only the words and bits that the rate unit of the proof uses.
module fakeregfile_64x64 (
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  // Two 4-bit counters per word and 34 words at four barrel and four endcap
  // links. The other bits read free data, and so does an idle read or a read
  // of the word written at the same edge.
  localparam integer USED_W = 8;
  localparam integer USED_WORDS = 34;

  reg [USED_W-1:0] mem[0:USED_WORDS-1];
  (* anyseq *) wire [63:0] free_data;

  always @(posedge wclk) begin
    if (wen_in && (waddr_in < USED_WORDS))
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in[USED_W-1:0]) |
          (wdata_in[USED_W-1:0] & wmask_in[USED_W-1:0]);
  end

  always @(posedge rclk) begin
    rdata_out <= free_data;
    if (ren_in && !(wen_in && (raddr_in == waddr_in)) && (raddr_in < USED_WORDS))
      rdata_out[USED_W-1:0] <= mem[raddr_in];
  end

endmodule
