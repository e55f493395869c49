[tasks]
copies_small proof copies_s
copies_large proof copies_l
schedule_small proof schedule_s
schedule_large proof schedule_l
reach_small reach schedule_s
reach_large reach schedule_l

[options]
proof: mode prove
reach: mode cover
reach: depth 40

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
copies_s: read_slang -I . -G NUM_BARREL=8 -G NUM_ENDCAP=16 -G SCHEDULE=0 --top smp_out_timing_fv smp_out_fmt.v smp_out_timing_fv.sv
copies_l: read_slang -I . -G NUM_BARREL=32 -G NUM_ENDCAP=72 -G SCHEDULE=0 --top smp_out_timing_fv smp_out_fmt.v smp_out_timing_fv.sv
schedule_s: read_slang -I . -G NUM_BARREL=8 -G NUM_ENDCAP=16 -G SCHEDULE=1 --top smp_out_timing_fv smp_out_fmt.v smp_out_timing_fv.sv
schedule_l: read_slang -I . -G NUM_BARREL=32 -G NUM_ENDCAP=72 -G SCHEDULE=1 --top smp_out_timing_fv smp_out_fmt.v smp_out_timing_fv.sv
prep -top smp_out_timing_fv

[files]
../../rtl/smp_out_fmt.v
../../rtl/include/smp_defs.vh
../../rtl/include/smp_build.vh
../../rtl/include/smp_cand_field.vh
smp_out_timing_fv.sv
