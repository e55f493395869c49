# Second engine at the small widths. The full width does not finish with
# smtbmc, so it is proven by BDDs in mk/secded.mk only.
[tasks]
w11
w8

[options]
mode bmc
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
w11: read_slang -G DATA_W=11 -G CHECK_W=5 smp_secded_enc.v smp_secded_dec.v smp_secded_fv.sv --top smp_secded_fv
w8: read_slang -G DATA_W=8 -G CHECK_W=5 smp_secded_enc.v smp_secded_dec.v smp_secded_fv.sv --top smp_secded_fv
prep -top smp_secded_fv

[files]
rtl/include/smp_secded_code.vh
rtl/smp_secded_enc.v
rtl/smp_secded_dec.v
formal/secded/smp_secded_fv.sv
