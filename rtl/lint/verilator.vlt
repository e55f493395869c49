`verilator_config

// INCLUDE FILES
// Every module that includes the localparam files sees all of their constants
// and uses only a few. The waiver matches the SMP_ prefix of those constants
// rather than the include files, because Verilator 5.052 applies a file waiver
// only to the first module that includes the file.
lint_off -rule UNUSEDPARAM -file "*" -match "*: 'SMP_*"

// RAM WRAPPER
// Macro columns are padded to 256 bits, and the pad bits of the read data are
// never used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_ram_sp.v" -match "*macro_rdata*"

// Register file macros are chosen by shape, so their pad bits of read data
// and their address bits above DEPTH are never used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_ram_2p.v" -match "*macro_rdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_ram_2p.v" -match "*'raddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_ram_2p.v" -match "*'waddr'*"

// RATE COUNTERS
// Every increment is carried at the width of the widest, and an accumulator
// takes the low bits that hold its own largest increment. The count trees
// are in heap order, whose node 0 does not exist. The third lane of a flush
// word is used only where a second macro holds counters past 256.
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_rate_acc.v" -match "*'inc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_rate_acc.v" -match "*'acc_iso_node'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_rate_acc.v" -match "*'acc_rem_node'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_rate.v" -match "*'rate_wr_sum_q'*"

// TOP LEVEL
// The sector mask reaches the trigger path folded into cfg_admit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_top.v" -match "*'cfg_mask'*"
