`verilator_config

// GATE NETLIST AND CELL MODELS
// The netlist, the platform cell models and their stand-ins are tool output
// or vendor files, not code of this project.
lint_off -file "*smp_top_netlist.v"
lint_off -file "*asap7sc7p5t_*"
lint_off -rule SPECIFYIGN -file "*asap7sc7p5t_*"
lint_off -file "*empty.v"
lint_off -file "*dv/gls/smp_gls_cells.v"

// The wrapper keeps the parameters of the RTL top to check them.
lint_off -rule UNUSEDPARAM -file "*dv/gls/smp_top.v"
