[tasks]
r0_w1
r1_w2
r3_w16

[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
r0_w1: read_slang -I . -G RETRIES=0 -G OBSERVE=1 --top smp_calib_fv smp_calib.v smp_calib_fv.sv
r1_w2: read_slang -I . -G RETRIES=1 -G OBSERVE=2 --top smp_calib_fv smp_calib.v smp_calib_fv.sv
r3_w16: read_slang -I . -G RETRIES=3 -G OBSERVE=16 --top smp_calib_fv smp_calib.v smp_calib_fv.sv
prep -top smp_calib_fv
# Out-of-range slices of the variable selects read as free values.
flatten
techmap t:$shiftx t:$shift
setundef -anyseq
opt_clean

[files]
../../rtl/smp_calib.v
../../rtl/include/smp_defs.vh
../../rtl/include/smp_build.vh
../../rtl/include/smp_regmap.vh
../../rtl/include/smp_calib_states.vh
dv/checkers/smp_calib_bound.svh ../../dv/checkers/smp_calib_bound.svh
smp_calib_fv.sv
