// Decoder stand-in for the proof: corrected data and flags are free, so no error report is trusted.
module smp_secded_dec #(
    parameter integer DATA_W  = 247,
    parameter integer CHECK_W = 9
) (
    input  [ DATA_W-1:0] dec_data_in,
    input  [CHECK_W-1:0] dec_check_in,
    output [ DATA_W-1:0] dec_data_out,
    output               dec_corrected,
    output               dec_uncorrectable
);
  (* anyseq *) wire [DATA_W-1:0] free_data;
  (* anyseq *) wire [1:0] free_flags;
  assign dec_data_out = free_data;
  assign dec_corrected = free_flags[0];
  assign dec_uncorrectable = free_flags[1];
endmodule
