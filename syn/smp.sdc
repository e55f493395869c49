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
# Every port other than a clock gets a minimum and a maximum delay, as a
# fraction of the period of the clock it is timed on. Registers on the board
# launch and capture every port. 30% of the period goes to their clock to
# output or setup time and the trace. An input changes no sooner than 5% of
# the period after the edge, and an output must hold that long after it.
set io_max_fraction 0.30
set io_min_fraction 0.05

proc smp_input_delays { ports clock period } {
  set_input_delay -max [expr {$::io_max_fraction * $period}] -clock $clock $ports
  set_input_delay -min [expr {$::io_min_fraction * $period}] -clock $clock $ports
}

proc smp_output_delays { ports clock period } {
  set_output_delay -max [expr {$::io_max_fraction * $period}] -clock $clock $ports
  set_output_delay -min [expr {-$::io_min_fraction * $period}] -clock $clock $ports
}

# Link words, flags and resets come from the PHY registers of each link's
# recovered clock, so each link is timed on its own lnk_clk.
set link_inputs {lnk_rst_n lnk_data lnk_charisk lnk_code_err lnk_disp_err}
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
  smp_input_delays $ports [get_clocks lnk_clk_$l] $link_period
}

# Every other group is timed on clk_sys and named by port, a bus by its name.
proc smp_sys_inputs { names } {
  foreach name $names {
    smp_input_delays [get_ports $name] [get_clocks clk_sys] $::sys_period
  }
}

proc smp_sys_outputs { names } {
  foreach name $names {
    smp_output_delays [get_ports $name] [get_clocks clk_sys] $::sys_period
  }
}

# The system reset is released by a clk_sys register of the board.
set reset_inputs {rst_sys_n}
smp_sys_inputs $reset_inputs

# TTC pulses come from the clk_sys registers of the TTC receiver.
set ttc_inputs {ttc_bcr ttc_ecr ttc_l1a}
smp_sys_inputs $ttc_inputs

# The APB master runs on clk_sys.
set apb_inputs {apb_paddr apb_psel apb_penable apb_pwrite apb_pwdata apb_pstrb apb_pprot}
smp_sys_inputs $apb_inputs

# The readout consumer drives TREADY from a clk_sys register.
set readout_inputs {ro_tready}
smp_sys_inputs $readout_inputs

# The transmitter PHYs sample both TX ports on clk_sys, straight from the
# output registers of smp_out_fmt.
set tx_outputs {tx0_data tx0_sof tx1_data tx1_sof}
smp_sys_outputs $tx_outputs

# Read data, responses and the interrupt go back to the APB master on clk_sys.
set apb_outputs {apb_prdata apb_pready apb_pslverr irq}
smp_sys_outputs $apb_outputs

# The AXI4-Stream consumer and the trigger throttle capture on clk_sys.
set readout_outputs {ro_tdata ro_tvalid ro_tlast busy}
smp_sys_outputs $readout_outputs

# The exchange ports meet the registers of the neighbouring chip on clk_sys.
# The board budget from the launch edge of one chip to the capture edge of
# the other is two periods, including the clock skew between the chips. Half
# a period goes to the clock-to-port time of the sender, one period to the
# board and half a period to the port-to-register time of the receiver, so
# both delays are 1.5 periods. The minimum delays are those of the other
# ports, 5% of the period, and the board absorbs the skew between the chips
# in its minimum delay.
# Each group is launched from registers, held for the whole crossing and
# captured two edges after its launch edge. Setup is therefore checked at
# the second edge (multicycle of 2) and hold stays at the launch edge
# (multicycle of 1).
set xch_fraction 1.5
set xch_inputs {xl_rx_data xu_rx_data}
set xch_outputs {xl_tx_data xu_tx_data}
set xch_max [expr {$xch_fraction * $sys_period}]
set xch_min [expr {$io_min_fraction * $sys_period}]
foreach name $xch_inputs {
  set ports [get_ports $name]
  set_input_delay -max $xch_max -clock [get_clocks clk_sys] $ports
  set_input_delay -min $xch_min -clock [get_clocks clk_sys] $ports
  set_multicycle_path 2 -setup -from $ports
  set_multicycle_path 1 -hold -from $ports
}
foreach name $xch_outputs {
  set ports [get_ports $name]
  set_output_delay -max $xch_max -clock [get_clocks clk_sys] $ports
  set_output_delay -min [expr {-$xch_min}] -clock [get_clocks clk_sys] $ports
  set_multicycle_path 2 -setup -to $ports
  set_multicycle_path 1 -hold -to $ports
}

# A port left out of the groups above would go untimed, so it stops the run.
proc smp_check_grouped { kind ports names } {
  foreach port $ports {
    set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
    if {[lsearch -exact $names $name] < 0} {
      error "smp.sdc: $kind port [get_name $port] is in no delay group"
    }
  }
}

smp_check_grouped input [all_inputs -no_clocks] \
  [concat $link_inputs $reset_inputs $ttc_inputs $apb_inputs $readout_inputs $xch_inputs]
smp_check_grouped output [all_outputs] \
  [concat $tx_outputs $apb_outputs $readout_outputs $xch_outputs]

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
# read, but an end-of-frame word written up to the pulse budget after a strobe
# edge must still be captured at the next clk_sys edge. The path therefore
# gets one system period less the pulse budget, a clock uncertainty of 100 ps
# (50 ps for each of the two unrelated clocks) and a margin of 100 ps.
# With -ignore_clock_latency OpenSTA takes the library setup time of the
# capturing register off this limit but not the clock uncertainty, so the
# uncertainty is part of the figure.
set slot_uncertainty 100.0
set slot_margin 100.0
set pulse_budget 300.0
set slot_max_delay [expr {$sys_period - $pulse_budget - $slot_uncertainty - $slot_margin}]

# The alignment pulse leaves its clk_sys registers and must reach the first
# register of the pulse synchronizer (an smp_sync whose instance path contains
# "pulse") within 300 ps. The write-side calibration bins are one word period
# wide and assume the pulse reaches every link at the same time.
set pulse_max_delay $pulse_budget

# WR_DELAY, LOCK_LOSS and PRBS15 leave clk_sys registers of the register file
# and reach the link domain without a synchronizer. WR_DELAY changes at the
# latest at the strobe edge that issues a pulse and is sampled when the link
# detects that pulse, at least two word periods later. LOCK_LOSS and PRBS15
# are specified to reach every link within one word period. All three get
# one word period, data path only, which leaves a word period of the
# WR_DELAY margin for the pulse path and the clock uncertainty.
# Synthesis names a register after one of the nets that it drives, so each
# bus is found by its register name or by the name of the port or wire that
# carries it (cfg_*, which no other clk_sys register drives).
set config_max_delay $link_period
set config_groups {
  WR_DELAY {*.lnk_wr_delay_r* *.cfg_wr_delay* cfg_wr_delay*}
  LOCK_LOSS {*.lock_loss_r* *.cfg_lock_loss* cfg_lock_loss*}
  PRBS15 {*.lnk_prbs15_r* *.cfg_prbs15* cfg_prbs15*}
}

# The LNK_COUNT hold register (lrx_hold_r, or a net that it drives) is read
# through the register file's link multiplexer without a synchronizer. It
# changes at the link edge that toggles the snapshot acknowledge, and
# SNAP_PEND clears at the earliest two clk_sys edges later, so a read that
# finds SNAP_PEND clear samples the hold register more than two system
# periods after it changed. The path gets one system period, data path only,
# and the other period is margin for the capture setup, the clock
# uncertainty and a late first synchronizer stage.
set hold_max_delay $sys_period

set hold_patterns {*lrx_hold_r* *lrx_count_hold* *.lnk_count* lnk_count*}

# Split a cell list by a list of name patterns into {matching other}.
proc smp_split_cells_any { cells patterns } {
  set matching {}
  set other {}
  foreach cell $cells {
    set name [get_full_name $cell]
    set hit 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set hit 1
        break
      }
    }
    if {$hit} {
      lappend matching $cell
    } else {
      lappend other $cell
    }
  }
  return [list $matching $other]
}

set sys_sources [all_registers -cells -clock [get_clocks clk_sys]]
set config_cells {}
foreach {bus patterns} $config_groups {
  lassign [smp_split_cells_any $sys_sources $patterns] matching sys_sources
  if {[llength $matching] == 0} {
    error "smp.sdc: no $bus registers ($patterns) found in clk_sys"
  }
  set config_cells [concat $config_cells $matching]
}

set slot_cells {}
set pulse_sync_cells {}
set hold_cells {}
foreach clock $link_clocks {
  set registers [all_registers -cells -clock $clock]
  lassign [smp_split_cells $registers *ram2c_word_r*] slots registers
  lassign [smp_split_cells_any $registers $hold_patterns] holds others
  lassign [smp_split_cells $others *pulse*sync_meta_r*] pulse_syncs link_targets

  # Every other crossing passes an smp_sync or a handshake, so it is left
  # untimed.
  if {[llength $others] > 0} {
    set_false_path -from $others -to [get_clocks clk_sys]
  }
  if {[llength $link_targets] > 0} {
    set_false_path -from $sys_sources -to $link_targets
  }
  set slot_cells [concat $slot_cells $slots]
  set pulse_sync_cells [concat $pulse_sync_cells $pulse_syncs]
  set hold_cells [concat $hold_cells $holds]
}

# A missing group means that the design no longer matches these exceptions.
if {[llength $slot_cells] == 0} {
  error "smp.sdc: no slot registers (ram2c_word_r) found in the link domains"
}
if {[llength $pulse_sync_cells] == 0} {
  error "smp.sdc: no pulse synchronizer registers (*pulse*sync_meta_r) found"
}
if {[llength $hold_cells] == 0} {
  error "smp.sdc: no count hold registers ($hold_patterns) found in the link domains"
}
set_max_delay -ignore_clock_latency -from $slot_cells -to [get_clocks clk_sys] $slot_max_delay
set_max_delay -ignore_clock_latency -from [get_clocks clk_sys] -to $pulse_sync_cells $pulse_max_delay
set_max_delay -ignore_clock_latency -from $config_cells -to $link_clocks $config_max_delay
set_max_delay -ignore_clock_latency -from $hold_cells -to [get_clocks clk_sys] $hold_max_delay
