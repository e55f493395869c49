[tasks]
prove small_build
large
stream small_build
full

[options]
prove: mode prove
prove: depth 4
large: mode prove
large: depth 4
timeout 300
stream: mode cover
stream: depth 60
full: mode cover
full: depth 100

[engines]
prove: smtbmc yices
large: smtbmc yices
stream: smtbmc yices
full: smtbmc boolector

[script]
read_verilog -formal fakeram7_64x256_fv.v
full: read_slang -DCOVER_FULL -I . smp_l1.v smp_l1_rec_fv.v smp_l1_ro.v smp_ram_sp.v smp_l1_fv.sv --top smp_l1_fv
large: read_slang -G NUM_BARREL=32 -G NUM_ENDCAP=72 -I . smp_l1.v smp_l1_rec_fv.v smp_l1_ro.v smp_ram_sp.v smp_l1_fv.sv --top smp_l1_fv
small_build: read_slang -I . smp_l1.v smp_l1_rec_fv.v smp_l1_ro.v smp_ram_sp.v smp_l1_fv.sv --top smp_l1_fv
prep -top smp_l1_fv

[files]
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/include/smp_cand_field.vh
rtl/smp_l1.v
rtl/smp_l1_ro.v
rtl/smp_ram_sp.v
formal/l1/smp_l1_fv.sv
formal/l1/smp_l1_rec_fv.v
formal/l1/fakeram7_64x256_fv.v
