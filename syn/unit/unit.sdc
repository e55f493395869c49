# Times are in picoseconds, the unit of the ASAP7 standard-cell Liberty.

# CLOCKS
# The same clocks as the block. Only smp_link has a link clock.
set sys_period 2272.7
set link_period 3125.0
set setup_uncertainty 50.0
set hold_uncertainty 10.0

create_clock -name clk_sys -period $sys_period [get_ports clk_sys]

set link_clocks {}
if {[llength [get_ports -quiet lnk_clk]] > 0} {
  create_clock -name lnk_clk -period $link_period [get_ports lnk_clk]
  lappend link_clocks [get_clocks lnk_clk]
}

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# BLOCK PORTS
# A port that is also a port of smp_top keeps the budget of the block. 30% of
# the period goes to the board register and the trace, and an input changes no
# sooner than 5% of the period after the edge.
set io_max_fraction 0.30
set io_min_fraction 0.05

proc smp_input_delays { ports clock max min } {
  set_input_delay -max $max -clock $clock $ports
  set_input_delay -min $min -clock $clock $ports
}

proc smp_output_delays { ports clock max min } {
  set_output_delay -max $max -clock $clock $ports
  set_output_delay -min [expr {-$min}] -clock $clock $ports
}

proc smp_block_inputs { ports clock period } {
  smp_input_delays $ports $clock [expr {$::io_max_fraction * $period}] \
    [expr {$::io_min_fraction * $period}]
}

proc smp_block_outputs { ports clock period } {
  smp_output_delays $ports $clock [expr {$::io_max_fraction * $period}] \
    [expr {$::io_min_fraction * $period}]
}

# UNIT PORTS
# Every signal between two units has one time on its net in smp_top, a share
# of the system period after the launching edge. The driving unit must bring
# it to its port 5% of the period earlier, which pays for the gates of smp_top
# between units and for the wire, and the receiving unit takes it at that
# time. Because a net has one time, units that meet their ports keep every
# joined path inside one period, through any number of units, as long as
# every unit sees the edge at the same time. The times follow the logic that
# the block has on each path:
#   25%  registered outputs, and every signal not listed below
#   45%  link status, calibration requests, overlap vetoes and isolation
#        marks, decoded from state or from other units in the same cycle
#   60%  slot candidates and the region-pair table read-back, which the
#        receiver only selects or compares
#   65%  register bus writes and register requests, decoded from the APB
#        access phase
#   70%  read-back data and the alignment request, which collects register
#        requests
#   80%  frame error events, write refusals and unit acks, which the
#        receiver only selects and registers
#   85%  the frame check of cycle 0, which the exchange unit only gates into
#        a register; it ends the slot path, so the link keeps most of the
#        1,772 ps slot limit for the frame check itself
# The window select of the spy unit (rbus_spy_win) is a register of the
# register file, taken with the address in the setup phase, so it keeps the
# 25% of a registered output like rbus_addr and rbus_write.
# The playback substitution in smp_top (one AND-OR per bit of the slot
# candidates, frame checks and admission, selected by registers of smp_spy)
# is one of the gates between units that the 5% pays for, so no budget moves
# with it. Before it these nets had no gate in smp_top, and the 5% held only
# their wire.
# For hold, a driver keeps its output for at least 20 ps after the edge, less
# than the clock-to-output time of a register at the fast corner, and a
# receiver counts on exactly that.
set unit_glue_fraction 0.05
set unit_default_fraction 0.25
set unit_fractions {
  lnk_up 0.45 lnk_ok 0.45 lnk_in_use 0.45 lnk_status 0.45 lnk_align_req 0.45 lnk_prbs_status 0.45
  cal_active 0.45 cal_align_req 0.45 cal_cfg_wr 0.45 cal_cfg_link 0.45 cal_cfg_en 0.45
  cal_cfg_mask 0.45 cal_cfg_wr_delay 0.45 cal_cfg_rd_offset 0.45 cal_cfg_bcid_ofs 0.45
  ovl_veto 0.45 ovl_not_iso 0.45
  lnk_rd_cand 0.60 lnk_rd_cand_b 0.60 lnk_rd_cand_e 0.60 rbus_ovl_rdata 0.60 rbus_iso_rdata 0.60
  rbus_xch_rdata 0.60
  reg_align_req 0.65 reg_snap_req 0.65 reg_cnt_clr 0.65 reg_sticky_clr 0.65 reg_prbs_clr 0.65
  rbus_cal_wr 0.65 rbus_l1_wr 0.65 rbus_ovl_wr 0.65 rbus_iso_wr 0.65 rbus_xch_wr 0.65
  rbus_rate_req 0.65 rbus_spy_req 0.65
  tim_align_req 0.70 rbus_cal_rdata 0.70 rbus_l1_rdata 0.70 rbus_rate_rdata 0.70 rbus_spy_rdata 0.70
  lnk_err_evt 0.80 rbus_cal_refuse 0.80 rbus_l1_refuse 0.80 rbus_rate_refuse 0.80 rate_ack 0.80 rbus_spy_refuse 0.80 spy_ack 0.80
  lnk_frame_pass 0.85
}
set unit_hold 20.0

proc smp_unit_fraction { name } {
  if {[dict exists $::unit_fractions $name]} {
    return [dict get $::unit_fractions $name]
  }
  return $::unit_default_fraction
}

proc smp_unit_input_max { name } {
  return [expr {[smp_unit_fraction $name] * $::sys_period}]
}

proc smp_unit_output_max { name } {
  return [expr {(1.0 - [smp_unit_fraction $name] + $::unit_glue_fraction) * $::sys_period}]
}

# The neighbouring unit sees the edge when the registers of this unit see it,
# because the clock tree of smp_top balances the insertion delay of every
# unit. Unit ports are therefore timed from the clock edge at one register of
# this unit. Timed from the clock port instead, every input of a unit with a
# deep tree needed a chain of hold buffers.
set reference_pin {}
foreach pin [all_registers -clock [get_clocks clk_sys] -clock_pins] {
  if {![string match *fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq {}} {
  error "unit.sdc: no clk_sys register to time the unit ports from"
}

proc smp_unit_inputs { ports name } {
  set clock [get_clocks clk_sys]
  set_input_delay -max [smp_unit_input_max $name] -clock $clock -reference_pin $::reference_pin $ports
  set_input_delay -min $::unit_hold -clock $clock -reference_pin $::reference_pin $ports
}

proc smp_unit_outputs { ports name } {
  set clock [get_clocks clk_sys]
  set_output_delay -max [smp_unit_output_max $name] -clock $clock -reference_pin $::reference_pin $ports
  set_output_delay -min [expr {-$::unit_hold}] -clock $clock -reference_pin $::reference_pin $ports
}

# Inter-unit signals carry the prefix of the unit that drives them.
set unit_prefixes {tim cfg reg rbus cal lnk dec ovl srt mlt l1 xch rate spy}

proc smp_port_names { ports } {
  set names {}
  foreach port $ports {
    lappend names [regsub {\[[0-9]+\]$} [get_name $port] ""]
  }
  return [lsort -unique $names]
}

# Link words, flags and reset come from the PHY registers of the link clock.
set link_inputs {lnk_rst_n lnk_data lnk_charisk lnk_code_err lnk_disp_err}
set reset_inputs {rst_sys_n}
set ttc_inputs {ttc_bcr ttc_ecr ttc_l1a}
set apb_inputs {apb_paddr apb_psel apb_penable apb_pwrite apb_pwdata apb_pstrb apb_pprot}
set readout_inputs {ro_tready}
set tx_outputs {tx0_data tx0_sof tx1_data tx1_sof}
set apb_outputs {apb_prdata apb_pready apb_pslverr irq}
set readout_outputs {ro_tdata ro_tvalid ro_tlast busy}

# The alignment pulse has its own budget below.
set pulse_ports {tim_align_pulse}

# EXCHANGE PORTS
# The board budget of an exchange word, from the launch edge in one chip to
# the capture edge in the other, is two periods including the skew between
# the two chips' clocks. Half a period is inside the sender, one period on
# the board and half a period inside the receiver, so both directions take
# an external delay of 1.5 periods. The earliest change is that of every
# block port.
set xch_inputs {xl_rx_data xu_rx_data}
set xch_outputs {xl_tx_data xu_tx_data}
set xch_max_fraction 1.5

set block_inputs [concat $ttc_inputs $apb_inputs $readout_inputs]
set block_outputs [concat $tx_outputs $apb_outputs $readout_outputs]

set grouped_inputs {}
set grouped_outputs {}
foreach name [smp_port_names [all_inputs -no_clocks]] {
  set ports [get_ports $name]
  set prefix [lindex [split $name _] 0]
  if {[lsearch -exact $link_inputs $name] >= 0} {
    if {[llength $link_clocks] == 0} {
      error "unit.sdc: link input $name without a link clock"
    }
    smp_block_inputs $ports [get_clocks lnk_clk] $link_period
  } elseif {[lsearch -exact $block_inputs $name] >= 0} {
    smp_block_inputs $ports [get_clocks clk_sys] $sys_period
  } elseif {[lsearch -exact $xch_inputs $name] >= 0} {
    smp_input_delays $ports [get_clocks clk_sys] [expr {$xch_max_fraction * $sys_period}] \
      [expr {$io_min_fraction * $sys_period}]
  } elseif {[lsearch -exact $pulse_ports $name] >= 0} {
    continue
  } elseif {[lsearch -exact $reset_inputs $name] >= 0 || [lsearch -exact $unit_prefixes $prefix] >= 0} {
    # The system reset of a unit is released by the reset synchronizer of
    # smp_top, a clk_sys register, so it is timed like a unit port.
    smp_unit_inputs $ports $name
  } else {
    continue
  }
  lappend grouped_inputs $name
}
foreach name [smp_port_names [all_outputs]] {
  set ports [get_ports $name]
  set prefix [lindex [split $name _] 0]
  if {[lsearch -exact $block_outputs $name] >= 0} {
    smp_block_outputs $ports [get_clocks clk_sys] $sys_period
  } elseif {[lsearch -exact $xch_outputs $name] >= 0} {
    smp_output_delays $ports [get_clocks clk_sys] [expr {$xch_max_fraction * $sys_period}] \
      [expr {$io_min_fraction * $sys_period}]
  } elseif {[lsearch -exact $pulse_ports $name] >= 0} {
    continue
  } elseif {[lsearch -exact $unit_prefixes $prefix] >= 0} {
    smp_unit_outputs $ports $name
  } else {
    continue
  }
  lappend grouped_outputs $name
}

# ALIGNMENT PULSE
# The pulse leaves its clk_sys register in smp_timing and must reach the first
# register of the pulse synchronizer of every link within 300 ps, because the
# write-side calibration bins assume that every link sees it at the same time.
# smp_timing gets 175 ps to its port, smp_link 75 ps from its port, and 50 ps
# are left for the wire. Both are datapath limits, as in the block.
set pulse_driver_budget 175.0
set pulse_receiver_budget 75.0

# A port left out of the groups above would go untimed, so it stops the run.
proc smp_check_grouped { kind names grouped } {
  foreach name $names {
    if {[lsearch -exact $grouped $name] < 0 && [lsearch -exact $::pulse_ports $name] < 0} {
      error "unit.sdc: $kind port $name is in no delay group"
    }
  }
}

smp_check_grouped input [smp_port_names [all_inputs -no_clocks]] $grouped_inputs
smp_check_grouped output [smp_port_names [all_outputs]] $grouped_outputs

# Each group of an exchange word is held from its launch edge for a whole
# crossing and taken by the other chip two edges after that edge, so the
# paths from and to the exchange ports take two periods for setup. Hold
# stays at the launch edge, since a group changes only there.
foreach name $xch_inputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_multicycle_path -setup 2 -from $ports
    set_multicycle_path -hold 1 -from $ports
  }
}
foreach name $xch_outputs {
  set ports [get_ports -quiet $name]
  if {[llength $ports] > 0} {
    set_multicycle_path -setup 2 -to $ports
    set_multicycle_path -hold 1 -to $ports
  }
}

# Link reset assertion is asynchronous and its release passes smp_rst_sync.
# The system reset reaches the link clock only through that synchronizer too.
if {[llength $link_clocks] > 0} {
  set_false_path -from [get_ports lnk_rst_n]
  set_false_path -from [get_ports rst_sys_n] -to [get_clocks lnk_clk]
}

# CLOCK DOMAIN CROSSINGS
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
# multiplexer on clk_sys, with the limit of the block (one system period less
# the 300 ps of the pulse path, 100 ps of clock uncertainty for the two
# unrelated clocks and a margin of 100 ps). OpenSTA takes only the library
# setup time off a max delay with -ignore_clock_latency, so the uncertainty is
# part of the figure. The multiplexer output leaves smp_link as lnk_rd_cand,
# so the output delay of that port is taken off the same limit.
set slot_max_delay [expr {$sys_period - 300.0 - 100.0 - 100.0}]

# WR_DELAY, LOCK_LOSS and PRBS15 come from registers of the register file and
# have one word period to the link registers in the block. Their ports keep
# the input delay of a registered output, which counts against the same
# limit. The LNK_COUNT hold register (lrx_hold_r, named lrx_count_hold after
# the port that it drives) has one system period to the read data
# register of the register file. Its port keeps the output delay of a
# registered output, which counts against that limit, so the link takes the
# 20% of the period that a registered output gets.
set config_ports {cfg_wr_delay cfg_lock_loss cfg_prbs15}
set config_max_delay $link_period
set hold_port lnk_count
set hold_max_delay $sys_period

if {[llength $link_clocks] > 0} {
  set registers [all_registers -cells -clock [get_clocks lnk_clk]]
  lassign [smp_split_cells $registers *ram2c_word_r*] slot_cells registers
  lassign [smp_split_cells $registers *lrx_count_hold*] hold_cells others
  lassign [smp_split_cells $others *pulse*sync_meta_r*] pulse_sync_cells link_targets
  if {[llength $slot_cells] == 0} {
    error "unit.sdc: no slot registers (ram2c_word_r) found in the link domain"
  }
  if {[llength $pulse_sync_cells] == 0} {
    error "unit.sdc: no pulse synchronizer registers (*pulse*sync_meta_r) found"
  }
  if {[llength $hold_cells] == 0} {
    error "unit.sdc: no count hold registers (lrx_count_hold) found in the link domain"
  }
  set config_inputs {}
  foreach name $config_ports {
    set ports [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      error "unit.sdc: no configuration port $name on the link unit"
    }
    set config_inputs [concat $config_inputs $ports]
  }
  if {[llength [get_ports -quiet $hold_port]] == 0} {
    error "unit.sdc: no count port $hold_port on the link unit"
  }

  # Every other crossing passes an smp_sync or a handshake, so it is left
  # untimed.
  set sys_clocks [get_clocks clk_sys]
  set sys_sources [all_registers -cells -clock $sys_clocks]
  foreach name $grouped_inputs {
    if {[lsearch -exact $link_inputs $name] < 0 && [lsearch -exact $config_ports $name] < 0} {
      set sys_sources [concat $sys_sources [get_ports $name]]
    }
  }
  set_false_path -from $others -to $sys_clocks
  set_false_path -from $sys_sources -to $link_targets
  set_max_delay -ignore_clock_latency -from $slot_cells -to $sys_clocks $slot_max_delay
  set_max_delay -ignore_clock_latency -from $config_inputs -to $link_targets $config_max_delay
  set_max_delay -ignore_clock_latency -from $hold_cells -to [get_ports $hold_port] $hold_max_delay

  # The limited crossings join unrelated clocks, where a hold check has no
  # meaning. The pointer distance, the synchronizers and the handshake cover
  # them instead.
  set_false_path -hold -from $slot_cells -to $sys_clocks
  set_false_path -hold -from [get_ports tim_align_pulse] -to $pulse_sync_cells
  set_false_path -hold -from $config_inputs -to $link_targets
  set_false_path -hold -from $hold_cells -to [get_ports $hold_port]

  set_input_delay 0.0 -clock [get_clocks clk_sys] [get_ports tim_align_pulse]
  set_max_delay -ignore_clock_latency -from [get_ports tim_align_pulse] -to $pulse_sync_cells \
    $pulse_receiver_budget
} elseif {[llength [get_ports -quiet tim_align_pulse*]] > 0} {
  set pulse_outputs [get_ports tim_align_pulse*]
  set_output_delay -max 0.0 -clock [get_clocks clk_sys] $pulse_outputs
  set_output_delay -min [expr {-$unit_hold}] -clock [get_clocks clk_sys] $pulse_outputs
  set_max_delay -ignore_clock_latency -from [get_clocks clk_sys] -to $pulse_outputs \
    $pulse_driver_budget
}
