module smp_secded_fv #(
    parameter int DATA_W  = 247,
    parameter int CHECK_W = 9
) (
    input logic [                 DATA_W-1:0] fv_data,
    input logic [$clog2(DATA_W+CHECK_W)-1:0] fv_bit_a,
    input logic [$clog2(DATA_W+CHECK_W)-1:0] fv_bit_b,
    input logic [       DATA_W+CHECK_W-1:0] fv_column
);

  localparam int HAM_W = CHECK_W - 1;
  localparam int LAST_POS = DATA_W + HAM_W;
  localparam int COL_W = DATA_W + CHECK_W;

  typedef logic [COL_W-1:0] col_t;

  // REFERENCE CODE
  // Position pos holds h[i] when pos is 2^i, otherwise the data bit whose
  // index is pos less the powers of two up to pos, less one.
  function automatic logic [CHECK_W-1:0] spec_check(logic [DATA_W-1:0] data);
    logic [LAST_POS:1] word;
    logic [CHECK_W-1:0] check;
    word  = '0;
    check = '0;
    for (int pos = 1; pos <= LAST_POS; pos++) begin
      if ((pos & (pos - 1)) != 0) word[pos] = data[pos-$clog2(pos+1)-1];
    end
    for (int i = 0; i < HAM_W; i++) begin
      for (int pos = 1; pos <= LAST_POS; pos++) begin
        if (pos[i]) check[i] = check[i] ^ word[pos];
      end
    end
    check[HAM_W] = (^data) ^ (^check[HAM_W-1:0]);
    return check;
  endfunction

  // REFERENCE DECODE
  // Any column as read, so that three or more flips and syndromes past the
  // last position are checked against the decoding rules as well.
  logic [HAM_W-1:0] ref_syndrome;
  logic ref_parity;
  logic [DATA_W-1:0] ref_data;
  logic ref_corrected, ref_uncorrectable;

  always_comb begin
    ref_syndrome = fv_column[DATA_W+:HAM_W] ^ spec_check(fv_column[DATA_W-1:0])[HAM_W-1:0];
    ref_parity = ^fv_column;
    ref_data = fv_column[DATA_W-1:0];
    for (int pos = 1; pos <= LAST_POS; pos++) begin
      if ((pos & (pos - 1)) != 0 && ref_parity && ref_syndrome == HAM_W'(pos))
        ref_data[pos-$clog2(pos+1)-1] = !ref_data[pos-$clog2(pos+1)-1];
    end
    ref_corrected = ref_parity && int'(ref_syndrome) <= LAST_POS;
    ref_uncorrectable = ref_parity ? int'(ref_syndrome) > LAST_POS : ref_syndrome != '0;
  end

  // CODEWORDS
  // A column is {P, h, data} as stored. The flips cover every bit of it.
  logic [CHECK_W-1:0] fv_check_ref;
  col_t fv_written;
  col_t fv_single;
  col_t fv_double;

  always_comb begin
    fv_check_ref = spec_check(fv_data);
    fv_written = {fv_check_ref, fv_data};
    fv_single = fv_written ^ (col_t'(1) << fv_bit_a);
    fv_double = fv_single ^ (col_t'(1) << fv_bit_b);
  end

  // DESIGN
  logic [CHECK_W-1:0] enc_check;
  logic [DATA_W-1:0] clean_data, single_data, double_data;
  logic clean_corrected, single_corrected, double_corrected;
  logic clean_uncorrectable, single_uncorrectable, double_uncorrectable;
  logic [DATA_W-1:0] any_data;
  logic any_corrected, any_uncorrectable;

  smp_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .enc_data (fv_data),
      .enc_check(enc_check)
  );

  smp_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec_clean (
      .dec_data_in      (fv_written[DATA_W-1:0]),
      .dec_check_in     (fv_written[COL_W-1:DATA_W]),
      .dec_data_out     (clean_data),
      .dec_corrected    (clean_corrected),
      .dec_uncorrectable(clean_uncorrectable)
  );

  smp_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec_single (
      .dec_data_in      (fv_single[DATA_W-1:0]),
      .dec_check_in     (fv_single[COL_W-1:DATA_W]),
      .dec_data_out     (single_data),
      .dec_corrected    (single_corrected),
      .dec_uncorrectable(single_uncorrectable)
  );

  smp_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec_double (
      .dec_data_in      (fv_double[DATA_W-1:0]),
      .dec_check_in     (fv_double[COL_W-1:DATA_W]),
      .dec_data_out     (double_data),
      .dec_corrected    (double_corrected),
      .dec_uncorrectable(double_uncorrectable)
  );

  smp_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec_any (
      .dec_data_in      (fv_column[DATA_W-1:0]),
      .dec_check_in     (fv_column[COL_W-1:DATA_W]),
      .dec_data_out     (any_data),
      .dec_corrected    (any_corrected),
      .dec_uncorrectable(any_uncorrectable)
  );

  // PROPERTIES
  always_comb begin
    assume (fv_bit_a < COL_W);
    assume (fv_bit_b < COL_W);
    assume (fv_bit_a != fv_bit_b);

    a_enc : assert (enc_check == fv_check_ref);

    a_clean_data : assert (clean_data == fv_data);
    a_clean_flags : assert (!clean_corrected && !clean_uncorrectable);

    a_single_data : assert (single_data == fv_data);
    a_single_flags : assert (single_corrected && !single_uncorrectable);

    a_double_data : assert (double_data == fv_double[DATA_W-1:0]);
    a_double_flags : assert (!double_corrected && double_uncorrectable);

    a_any_flags : assert (any_corrected == ref_corrected && any_uncorrectable == ref_uncorrectable);
  end

  // The BDDs of the corrected data of an arbitrary column grow too large at
  // the full width, so this check is made at the small widths only.
  generate
    if (COL_W <= 64) begin : g_any_data
      always_comb a_any_data : assert (any_data == ref_data);
    end
  endgenerate

endmodule
