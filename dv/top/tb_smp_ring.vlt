`verilator_config

// The second chip of the ring is the chip testbench compiled under other names.
lint_off -rule DECLFILENAME -file "*dv/top/*" -match "*peer*"

// With smp_top instantiated twice, Verilator compares the function arguments named link in
// the units with the generate variable link of smp_top, which is not in their scope.
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*'link'*"
