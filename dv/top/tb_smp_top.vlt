`verilator_config

// The APB checker samples the reset of the top in its disable conditions,
// while the reset synchronizer behind the port uses it asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/smp_top.v" -match "*rst_sys_n*"
