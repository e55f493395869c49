[tasks]
prove small_build order
large large_build order
track small_build
track_large large_build track
progress small_build
progress_large large_build progress
stream small_build covers
full covers

[options]
order: mode prove
order: depth 4
track: mode prove
track: depth 4
progress: mode prove
progress: depth 2
timeout 900
stream: mode cover
stream: depth 60
full: mode cover
full: depth 100

[engines]
order: smtbmc yices
track: smtbmc bitwuzla
progress: smtbmc bitwuzla
stream: smtbmc yices
full: smtbmc boolector

[script]
read_verilog -formal fakeram7_64x256_fv.v smp_l1_watch_fv.v
full: read_slang -DCOVER_FULL -I . smp_l1.v smp_l1_copy.v smp_secded_dec_fv.v smp_l1_rec_fv.v smp_l1_ro.v smp_ram_sp.v smp_l1_fv.sv --top smp_l1_fv
large_build: read_slang -G NUM_BARREL=32 -G NUM_ENDCAP=72 -I . smp_l1.v smp_l1_copy.v smp_secded_dec_fv.v smp_l1_rec_fv.v smp_l1_ro.v smp_ram_sp.v smp_l1_fv.sv --top smp_l1_fv
small_build: read_slang -I . smp_l1.v smp_l1_copy.v smp_secded_dec_fv.v smp_l1_rec_fv.v smp_l1_ro.v smp_ram_sp.v smp_l1_fv.sv --top smp_l1_fv
prep -top smp_l1_fv
# Three stages, each taking the properties proven by the ones before it as
# assumptions: event order, then the tracking invariants, then progress.
order: chformal -remove smp_l1_fv/g_track* smp_l1_fv/i_track_* smp_l1_fv/i_rank smp_l1_fv/a_progress
covers: chformal -remove smp_l1_fv/g_track* smp_l1_fv/i_track_* smp_l1_fv/i_rank smp_l1_fv/a_progress
track: chformal -remove smp_l1_fv/i_rank smp_l1_fv/a_progress
track: chformal -assert2assume t:$check smp_l1_fv/g_track* %d smp_l1_fv/i_track_* %d
progress: chformal -assert2assume t:$check smp_l1_fv/i_rank %d smp_l1_fv/a_progress %d

[files]
rtl/include/smp_defs.vh
rtl/include/smp_build.vh
rtl/include/smp_regmap.vh
rtl/include/smp_cand_field.vh
rtl/smp_l1.v
rtl/smp_l1_copy.v
rtl/smp_l1_ro.v
rtl/smp_ram_sp.v
formal/l1/smp_l1_fv.sv
formal/l1/smp_l1_rec_fv.v
formal/l1/fakeram7_64x256_fv.v
formal/l1/smp_l1_watch_fv.v
formal/l1/smp_secded_dec_fv.v
dv/checkers/smp_l1_bound.svh dv/checkers/smp_l1_bound.svh
