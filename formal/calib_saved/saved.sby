[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top smp_calib_saved_fv smp_calib.v smp_calib_mutant.v smp_calib_saved_fv.sv
prep -top smp_calib_saved_fv
# Out-of-range slices of the link multiplexer read as zero in both copies.
flatten
techmap t:$shiftx t:$shift
setundef -zero
opt_clean

[files]
rtl/smp_calib.v
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/include/smp_calib_states.vh
smp_calib_mutant.v
smp_calib_saved_fv.sv
