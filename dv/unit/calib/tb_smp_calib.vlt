`verilator_config

// Scenario tables and result fields are plain ints, of which the link index
// and the register words use only the low bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/calib/tb_smp_calib.sv"
lint_off -rule IMPLICITSTATIC -file "*dv/unit/calib/tb_smp_calib.sv"

// The clock is toggled from its declared start value.
lint_off -rule PROCASSINIT -file "*dv/unit/calib/tb_smp_calib.sv"

// The timing and link models reset asynchronously, and the scenario tasks
// write their state between runs.
lint_off -rule SYNCASYNCNET -file "*dv/unit/calib/tb_smp_calib.sv"
lint_off -rule BLKSEQ -file "*dv/unit/calib/tb_smp_calib.sv"

// The checker reads the register bus fields it checks and no others.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/smp_calib_chk.sv"
