[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top smp_regs_m066_fv smp_regs.v smp_regs_m066.v smp_regs_m066_fv.sv
prep -top smp_regs_m066_fv

[files]
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/smp_regs.v
smp_regs_m066.v
smp_regs_m066_fv.sv
