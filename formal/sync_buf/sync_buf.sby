# k-induction at depth 1. The helper invariants give every register of the
# pulse, arm, write pointer and read pointer paths as a function of the time
# base, so the proof covers every later crossing.
[tasks]
barrel_proof proof barrel
endcap_proof proof endcap
barrel_reach reach barrel
endcap_reach reach endcap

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
barrel: read_slang -I . -G NUM_CAND=2 smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv --top smp_sync_buf_fv
endcap: read_slang -I . -G NUM_CAND=4 smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv --top smp_sync_buf_fv
prep -top smp_sync_buf_fv

[files]
../../rtl/smp_sync_buf.v
../../rtl/smp_sync.v
../../rtl/include/smp_defs.vh
../../rtl/include/smp_regmap.vh
smp_ram_2c_fv.v
smp_sync_buf_fv.sv
smp_sync_buf_fv_time.v
