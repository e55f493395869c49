// Behavioural model of the ASAP7 fakeregfile_64x64 register file, one write and one read port.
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

  reg [63:0] mem[0:63];

  // WRITE, bits with their mask bit set
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // READ
  // Read data is valid only in the cycle after a read, and unknown after an
  // idle cycle. Neither the Liberty file nor the LEF says what a read of the
  // address written at the same edge returns, so it returns unknown here.
  always @(posedge rclk) begin
    if (ren_in && wen_in && (raddr_in == waddr_in)) rdata_out <= {64{1'bx}};
    else if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= {64{1'bx}};
  end

endmodule
