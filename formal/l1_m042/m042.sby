[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top smp_l1_m042_fv smp_l1.v smp_l1_m042.v smp_l1_copy.v smp_l1_ro.v smp_ram_sp.v smp_l1_rec_fv.v smp_secded_dec_fv.v fakeram7_64x256_fv.v smp_l1_m042_fv.sv
prep -top smp_l1_m042_fv

[files]
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/include/smp_cand_field.vh
rtl/smp_l1.v
rtl/smp_l1_copy.v
rtl/smp_l1_ro.v
rtl/smp_ram_sp.v
formal/l1/smp_l1_rec_fv.v
formal/l1/smp_secded_dec_fv.v
formal/l1/fakeram7_64x256_fv.v
smp_l1_m042.v
smp_l1_m042_fv.sv
