[gold]
read_verilog -I rtl/include rtl/smp_frame_mon.v rtl/smp_crc8.v
read_verilog eqv/smp_frame_mon_eqv.v
chparam -set NUM_CAND @NUM_CAND@ smp_frame_mon_eqv
prep -top smp_frame_mon_eqv
flatten

[gate]
read_verilog -I rtl/include mutant/smp_frame_mon.v rtl/smp_crc8.v
read_verilog eqv/smp_frame_mon_eqv.v
chparam -set NUM_CAND @NUM_CAND@ smp_frame_mon_eqv
prep -top smp_frame_mon_eqv
flatten

[match smp_frame_mon_eqv]
nodefault
gold-match clk
gold-match rst_sys_n
gold-match tim_*
gold-match cfg_*
gold-match reg_*
gold-match sbf_*
gold-match fmn_*

[collect smp_frame_mon_eqv]
group *

[strategy sby]
use sby
engine abc pdr
xprop off
