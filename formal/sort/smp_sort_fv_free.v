module smp_sort_fv_free (
    output [95:0]  fv_field,     // pT and payload of one slice, new every cycle
    output [125:0] fv_noise_rec  // one slice of records, new every cycle
);

  // This module is read by the native Yosys frontend, because read_slang
  // ignores the anyseq attribute.
  (* anyseq *)reg [ 95:0] fv_field_free;
  (* anyseq *)reg [125:0] fv_noise_free;

  assign fv_field = fv_field_free;
  assign fv_noise_rec = fv_noise_free;

endmodule
