`verilator_config

// The testbench asserts reset at a random point inside a cycle.
lint_off -rule ZERODLY -file "*dv/unit/regs/tb_smp_regs.sv"

// The checker samples reset in its disable conditions as well as in its counters.
lint_off -rule SYNCASYNCNET -file "*dv/unit/regs/tb_smp_regs.sv"
