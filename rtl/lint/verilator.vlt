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

// TOP LEVEL
// The sector mask reaches the trigger path folded into cfg_admit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/smp_top.v" -match "*'cfg_mask'*"
