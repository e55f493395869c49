module smp_sort_fv_free (
    output [95:0] fv_pt,  // 24 pT codes, fixed for the whole trace
    output [287:0] fv_payload,  // 24 flags and RoI fields, fixed
    output [125:0] fv_noise_rec  // one slice, new every cycle
);

  // This module is read by the native Yosys frontend, because read_slang
  // ignores the anyconst and anyseq attributes.
  (* anyconst *)reg [ 95:0] fv_pt_hold;
  (* anyconst *)reg [287:0] fv_payload_hold;
  (* anyseq *)reg [125:0] fv_noise_free;

  assign fv_pt = fv_pt_hold;
  assign fv_payload = fv_payload_hold;
  assign fv_noise_rec = fv_noise_free;

endmodule
