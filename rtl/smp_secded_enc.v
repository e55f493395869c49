// Check bits of the extended Hamming code that protects a pipeline memory column.
module smp_secded_enc #(
    parameter integer DATA_W  = 247,
    parameter integer CHECK_W = 9
) (
    input  [ DATA_W-1:0] enc_data,
    output [CHECK_W-1:0] enc_check  // {P, h}
);

  localparam integer HAM_W = CHECK_W - 1;

  `include "smp_secded_code.vh"

  generate
    if (CHECK_W != smp_secded_width(DATA_W) + 1) begin : g_width_error
      $error("smp_secded_enc: CHECK_W does not match DATA_W");
    end
  endgenerate

  // CHECK BITS
  genvar i;
  generate
    for (i = 0; i <= HAM_W; i = i + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = smp_secded_row(i);
      assign enc_check[i] = ^(enc_data & MASK);
    end
  endgenerate

endmodule
