# k-induction at depth 6. The helper invariants of the harness relate the
# registers that each unit and its checker load from the same inputs, so
# every property is inductive within one crossing. The cover task reaches a
# crossing with both ends of both chips used, each chip with a veto and a
# mark.
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 6
reach: mode cover
reach: depth 30

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -I . --top smp_xchg_fv smp_xchg.v smp_crc8.v smp_xchg_chk.sv smp_xchg_fv.sv
prep -top smp_xchg_fv

[files]
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/smp_xchg.v
rtl/smp_crc8.v
dv/checkers/smp_xchg_chk.sv
formal/xchg/smp_xchg_fv.sv
