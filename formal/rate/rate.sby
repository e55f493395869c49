[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 62
prove: vcd_sim on
reach: mode cover
reach: depth 62

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_verilog -formal fakeregfile_64x64_fv.v
read_slang -I . --top smp_rate_fv smp_rate.v smp_rate_acc.v smp_ram_2p.v smp_rate_fv.sv
prep -top smp_rate_fv
# Out-of-range part-selects of the unit leave x bits, which the AIGER flow of
# abc refuses. They are made free values, which only adds behaviours.
prove: flatten
prove: memory_map -formal
prove: techmap
prove: opt -fast
prove: setundef -anyseq

[files]
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/include/smp_slice_map.vh
rtl/include/smp_rate.vh
rtl/smp_rate.v
rtl/smp_rate_acc.v
rtl/smp_ram_2p.v
formal/rate/fakeregfile_64x64_fv.v
formal/rate/smp_rate_fv.sv
dv/checkers/smp_rate_model.svh dv/checkers/smp_rate_model.svh
