[gold]
read_verilog -I rtl/include rtl/smp_calib.v
read_verilog eqv/smp_calib_eqv.v
prep -top smp_calib_eqv
flatten
# Out-of-range slices of the link multiplexer read as zero on both sides.
techmap t:$shiftx t:$shift
setundef -zero

[gate]
read_verilog -I rtl/include mutant/smp_calib.v
read_verilog eqv/smp_calib_eqv.v
prep -top smp_calib_eqv
flatten
# Out-of-range slices of the link multiplexer read as zero on both sides.
techmap t:$shiftx t:$shift
setundef -zero

[match smp_calib_eqv]
nodefault
gold-match clk_sys
gold-match rst_sys_n
gold-match tim_*
gold-match cfg_*
gold-match lnk_*
gold-match rbus_*
gold-match cal_*

[collect smp_calib_eqv]
group *

[strategy sby]
use sby
engine abc pdr
xprop off
