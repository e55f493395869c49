# k-induction at depth 1. The helper invariants give every register of the
# pulse, arm, write pointer and read pointer paths as a function of the time
# base, so the proof covers every later crossing. Each link type is proved
# with the slot read of each build, which lasts one cycle longer in the small
# build.
[tasks]
barrel_large_proof proof barrel_large
endcap_large_proof proof endcap_large
barrel_small_proof proof barrel_small
endcap_small_proof proof endcap_small
barrel_large_reach reach barrel_large
endcap_large_reach reach endcap_large
barrel_small_reach reach barrel_small
endcap_small_reach reach endcap_small

[options]
proof: mode prove
proof: depth 1
reach: mode cover
reach: depth 320
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal smp_sync_buf_fv_time.v
barrel_large: read_slang -I . -G NUM_CAND=2 -G NUM_BARREL=32 -G NUM_ENDCAP=72 smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv --top smp_sync_buf_fv
endcap_large: read_slang -I . -G NUM_CAND=4 -G NUM_BARREL=32 -G NUM_ENDCAP=72 smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv --top smp_sync_buf_fv
barrel_small: read_slang -I . -G NUM_CAND=2 -G NUM_BARREL=8 -G NUM_ENDCAP=16 smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv --top smp_sync_buf_fv
endcap_small: read_slang -I . -G NUM_CAND=4 -G NUM_BARREL=8 -G NUM_ENDCAP=16 smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv --top smp_sync_buf_fv
prep -top smp_sync_buf_fv

[files]
../../rtl/smp_sync_buf.v
../../rtl/smp_sync.v
../../rtl/include/smp_defs.vh
../../rtl/include/smp_build.vh
../../rtl/include/smp_regmap.vh
smp_ram_2c_fv.v
smp_sync_buf_fv.sv
smp_sync_buf_fv_time.v
