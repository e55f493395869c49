// Behavioural model of the ASAP7 fakeregfile_32x46 register file, one write and one read port.
module fakeregfile_32x46 (
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output reg [45:0] rdata_out,
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);

  reg [45:0] mem[0:31];

  // WRITE, bits with their mask bit set
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // READ
  // Read data is valid only in the cycle after a read, and unknown after an
  // idle cycle. Neither the Liberty file nor the LEF says what a read of the
  // address written at the same edge returns, so it returns unknown here.
  always @(posedge rclk) begin
    if (ren_in && wen_in && (raddr_in == waddr_in)) rdata_out <= {46{1'bx}};
    else if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= {46{1'bx}};
  end

endmodule
