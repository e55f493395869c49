# Times are in picoseconds, the unit of the ASAP7 standard-cell Liberty.

# CLOCKS
set sys_period 2272.7
set link_period 3125.0
set setup_uncertainty 50.0
set hold_uncertainty 10.0

create_clock -name clk_sys -period $sys_period [get_ports clk_sys]

set link_clocks {}
set num_links [llength [get_ports lnk_clk*]]
for {set l 0} {$l < $num_links} {incr l} {
  create_clock -name lnk_clk_$l -period $link_period [get_ports "lnk_clk\[$l\]"]
  lappend link_clocks [get_clocks lnk_clk_$l]
}

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# INPUTS AND OUTPUTS
# Each link port is timed on its own recovered clock, everything else on clk_sys.
set io_max_fraction 0.30
set io_min_fraction 0.05

proc smp_io_delays { ports clock period } {
  set_input_delay -max [expr {$::io_max_fraction * $period}] -clock $clock $ports
  set_input_delay -min [expr {$::io_min_fraction * $period}] -clock $clock $ports
}

for {set l 0} {$l < $num_links} {incr l} {
  set ports [get_ports "lnk_rst_n\[$l\]"]
  for {set b [expr {16 * $l}]} {$b < 16 * ($l + 1)} {incr b} {
    lappend ports [get_ports "lnk_data\[$b\]"]
  }
  for {set b [expr {2 * $l}]} {$b < 2 * ($l + 1)} {incr b} {
    foreach name {lnk_charisk lnk_code_err lnk_disp_err} {
      lappend ports [get_ports "$name\[$b\]"]
    }
  }
  smp_io_delays $ports [get_clocks lnk_clk_$l] $link_period
}

set sys_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![string match lnk_* [get_name $port]]} {
    lappend sys_inputs $port
  }
}
smp_io_delays $sys_inputs [get_clocks clk_sys] $sys_period
set_output_delay -max [expr {$io_max_fraction * $sys_period}] -clock clk_sys [all_outputs]
set_output_delay -min [expr {-$io_min_fraction * $sys_period}] -clock clk_sys [all_outputs]

# Reset assertion is asynchronous and release passes smp_rst_sync in each domain.
set_false_path -from [get_ports {rst_sys_n lnk_rst_n*}]

# CLOCK DOMAIN CROSSINGS
# The max-delay exceptions use -ignore_clock_latency, the OpenSTA form of a
# datapath-only limit.
# Link clocks never meet each other. They are not declared as a group with
# clk_sys, because a clock group would also remove the two max-delay
# exceptions below, which OpenSTA ranks under false paths.
if {$num_links > 1} {
  set groups {}
  foreach clock $link_clocks {
    lappend groups -group $clock
  }
  set_clock_groups -asynchronous {*}$groups
}

# Split a cell list by a name pattern into {matching other}.
proc smp_split_cells { cells pattern } {
  set matching {}
  set other {}
  foreach cell $cells {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend matching $cell
    } else {
      lappend other $cell
    }
  }
  return [list $matching $other]
}

# The slot registers of smp_ram_2c (ram2c_word_r) are read through a plain
# multiplexer on clk_sys. The pointer distance keeps a slot stable while it is
# read, but an end-of-frame word written just before a strobe edge must still
# be captured at the next clk_sys edge. The path therefore gets one system
# period less uncertainty, a margin, and the budget of the pulse path, which
# can move the write side by up to that much. OpenSTA takes the library setup
# time of the capturing register off this limit itself.
set slot_margin 100.0
set pulse_budget 300.0
set slot_max_delay [expr {$sys_period - $setup_uncertainty - $slot_margin - $pulse_budget}]

# The alignment pulse leaves its clk_sys registers and must reach the first
# register of the pulse synchronizer (an smp_sync whose instance path contains
# "pulse") within 300 ps. The write-side calibration bins are one word period
# wide and assume the pulse reaches every link at the same time.
set pulse_max_delay $pulse_budget

set slot_cells {}
set pulse_sync_cells {}
foreach clock $link_clocks {
  set registers [all_registers -cells -clock $clock]
  lassign [smp_split_cells $registers *ram2c_word_r*] slots others
  lassign [smp_split_cells $registers *pulse*sync_meta_r*] pulse_syncs link_targets

  # Every other crossing passes an smp_sync or a handshake with quasi-static
  # data, so it is left untimed.
  if {[llength $others] > 0} {
    set_false_path -from $others -to [get_clocks clk_sys]
  }
  if {[llength $link_targets] > 0} {
    set_false_path -from [get_clocks clk_sys] -to $link_targets
  }
  set slot_cells [concat $slot_cells $slots]
  set pulse_sync_cells [concat $pulse_sync_cells $pulse_syncs]
}

# A missing group means that the design no longer matches these exceptions.
if {[llength $slot_cells] == 0} {
  error "smp.sdc: no slot registers (ram2c_word_r) found in the link domains"
}
if {[llength $pulse_sync_cells] == 0} {
  error "smp.sdc: no pulse synchronizer registers (*pulse*sync_meta_r) found"
}
set_max_delay -ignore_clock_latency -from $slot_cells -to [get_clocks clk_sys] $slot_max_delay
set_max_delay -ignore_clock_latency -from [get_clocks clk_sys] -to $pulse_sync_cells $pulse_max_delay
