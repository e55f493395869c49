// Combinational CRC-8 over a fixed number of bytes, byte 0 first, most significant bit first.
module smp_crc8 #(
    parameter integer NUM_BYTES = 6,
    parameter [7:0] POLY = 8'h07,
    parameter [7:0] INIT = 8'h00
) (
    input  [8*NUM_BYTES-1:0] crc_data,
    output [            7:0] crc_out
);

  function automatic [7:0] crc_of_bytes(input [8*NUM_BYTES-1:0] data);
    integer b;
    integer i;
    reg [7:0] crc;
    begin
      crc = INIT;
      for (b = 0; b < NUM_BYTES; b = b + 1) begin
        crc = crc ^ data[8*b+:8];
        for (i = 0; i < 8; i = i + 1) begin
          crc = crc[7] ? ((crc << 1) ^ POLY) : (crc << 1);
        end
      end
      crc_of_bytes = crc;
    end
  endfunction

  assign crc_out = crc_of_bytes(crc_data);

endmodule
