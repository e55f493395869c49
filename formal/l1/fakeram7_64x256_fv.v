// Data memory stand-in for the proof: read data is free, so no beat content is trusted.
module fakeram7_64x256 (
    input clk,
    input [5:0] addr_in,
    input we_in,
    input ce_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
  (* anyseq *) wire [255:0] free_data;
  assign rd_out = free_data;
endmodule
