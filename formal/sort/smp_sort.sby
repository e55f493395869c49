# Bounded proof, 36 cycles: reset, then three crossings loaded into the final
# register. smtbmc with yices did not decide the first checked step within ten
# minutes, abc bmc3 decides all 36 in about four. A failure names its frame,
# and smtbmc at that depth gives the trace.
[options]
mode bmc
depth 36
aigsmt none

[engines]
abc bmc3

[script]
read_verilog -formal smp_sort_fv_free.v
read_slang -I . smp_sort.v smp_sort_net.v smp_sort_fv.sv --top smp_sort_fv
prep -top smp_sort_fv

[files]
rtl/include/smp_defs.vh
rtl/smp_sort.v
rtl/smp_sort_net.v
formal/sort/smp_sort_fv.sv
formal/sort/smp_sort_fv_free.v
