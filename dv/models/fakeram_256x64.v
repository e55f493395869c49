// Behavioural model of the ASAP7 fakeram_256x64 single-port SRAM macro.
module fakeram_256x64 (
    input clk,
    input [7:0] addr_in,
    input we_in,
    input ce_in,
    input [63:0] wd_in,
    output reg [63:0] rd_out
);

  reg [63:0] mem[0:255];

  // Read data is valid only in the cycle after a read. A write or an idle
  // cycle leaves it unknown, so a user that relies on a held value fails.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {64{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {64{1'bx}};
    end
  end

endmodule
