# k-induction. The helper invariants in the harness check every network
# boundary, so the step needs only four cycles of input. The depth of 14
# lets the base case reach the first output, so a fault there gives a trace.
# A cover task shows a full output list in crossing 1.
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 14
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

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
