[gold]
read_verilog -I rtl/include rtl/smp_link_rx.v rtl/smp_sync.v rtl/smp_rst_sync.v
read_verilog eqv/smp_link_rx_eqv.v
chparam -set NUM_CAND @NUM_CAND@ smp_link_rx_eqv
prep -top smp_link_rx_eqv
flatten

[gate]
read_verilog -I rtl/include mutant/smp_link_rx.v rtl/smp_sync.v rtl/smp_rst_sync.v
read_verilog eqv/smp_link_rx_eqv.v
chparam -set NUM_CAND @NUM_CAND@ smp_link_rx_eqv
prep -top smp_link_rx_eqv
flatten

[match smp_link_rx_eqv]
nodefault
gold-match clk
gold-match rst_sys_n
gold-match lnk_*
gold-match cfg_*
gold-match sbf_*
gold-match lrx_*

[collect smp_link_rx_eqv]
group *

[strategy sby]
use sby
engine abc pdr
xprop off
