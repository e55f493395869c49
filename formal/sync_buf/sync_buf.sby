[tasks]
barrel_proof proof barrel
endcap_proof proof endcap
barrel_reach reach barrel
endcap_reach reach endcap

[options]
proof: mode bmc
proof: depth 1100
reach: mode cover
reach: depth 320
multiclock on

[engines]
proof: abc bmc3
reach: smtbmc yices

[script]
read_verilog -formal -sv -I . smp_sync_buf.v smp_sync.v smp_ram_2c_fv.v smp_sync_buf_fv.sv
barrel: chparam -set NUM_CAND 2 smp_sync_buf_fv
endcap: chparam -set NUM_CAND 4 smp_sync_buf_fv
prep -top smp_sync_buf_fv

[files]
../../rtl/smp_sync_buf.v
../../rtl/smp_sync.v
../../rtl/include/smp_defs.vh
../../rtl/include/smp_regmap.vh
smp_ram_2c_fv.v
smp_sync_buf_fv.sv
