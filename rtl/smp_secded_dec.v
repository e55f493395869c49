// Single error correction and double error detection of a pipeline memory column as read.
module smp_secded_dec #(
    parameter integer DATA_W  = 247,
    parameter integer CHECK_W = 9
) (
    input  [ DATA_W-1:0] dec_data_in,
    input  [CHECK_W-1:0] dec_check_in,      // {P, h}
    output [ DATA_W-1:0] dec_data_out,
    output               dec_corrected,
    output               dec_uncorrectable
);

  localparam integer HAM_W = CHECK_W - 1;
  localparam integer LAST_POS = DATA_W + HAM_W;

  `include "smp_secded_code.vh"

  generate
    if (CHECK_W != smp_secded_width(DATA_W) + 1) begin : g_width_error
      $error("smp_secded_dec: CHECK_W does not match DATA_W");
    end
  endgenerate

  // SYNDROME AND PARITY
  wire [HAM_W-1:0] dec_syndrome;
  wire dec_parity = ^{dec_check_in, dec_data_in};
  genvar i;

  generate
    for (i = 0; i < HAM_W; i = i + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = smp_secded_row(i);
      assign dec_syndrome[i] = ^{dec_check_in[i], dec_data_in & MASK};
    end
  endgenerate

  // CORRECTION
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_correct
      localparam integer POS = smp_secded_position(i);
      assign dec_data_out[i] = dec_data_in[i] ^ (dec_parity & (dec_syndrome == POS[HAM_W-1:0]));
    end
  endgenerate

  // FLAGS
  // An odd syndrome past the last position takes three or more flips and is
  // reported as uncorrectable. At DATA_W = 247 the code fills every position
  // and the compare is left out.
  wire dec_beyond;
  wire dec_clean = dec_syndrome == {HAM_W{1'b0}};

  generate
    if (LAST_POS < (1 << HAM_W) - 1) begin : g_short
      assign dec_beyond = dec_syndrome > LAST_POS[HAM_W-1:0];
    end else begin : g_full
      assign dec_beyond = 1'b0;
    end
  endgenerate

  assign dec_corrected = dec_parity & ~dec_beyond;
  assign dec_uncorrectable = dec_parity ? dec_beyond : ~dec_clean;

endmodule
