# Resets are not buffered before placement, so earlier stages time data pins only.
if {$::env(SMP_STA_STAGE) ne "route" && $::env(SMP_STA_STAGE) ne "final"} {
  set sta_recovery_removal_checks_enabled 0
}

# Slack summary of every corner, written to SMP_STA_REPORT.
set report [open $::env(SMP_STA_REPORT) w]
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set wns [sta::worst_slack -$min_max -corner $corner]
    set tns [sta::total_negative_slack -$min_max -corner $corner]
    puts $report [format "%s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}

# LIMITED CROSSINGS
# Every max-delay crossing of the SDC must reach the design: its worst path at
# each corner is written as "cdc <corner> <crossing> paths <n> wns <slack>",
# and a crossing without a timed path or with another check on it fails in
# scripts/sta.sh. The groups are found by the names the SDC uses.
proc smp_cells_matching { cells patterns } {
  set matching {}
  foreach cell $cells {
    foreach pattern $patterns {
      if {[string match $pattern [get_full_name $cell]]} {
        lappend matching $cell
        break
      }
    }
  }
  return $matching
}

set sys_clock [get_clocks clk_sys]
set link_clock_list {}
foreach clock [all_clocks] {
  if {[get_name $clock] ne "clk_sys"} {
    lappend link_clock_list $clock
  }
}
set link_registers {}
foreach clock $link_clock_list {
  set link_registers [concat $link_registers [all_registers -cells -clock $clock]]
}
set sys_registers [all_registers -cells -clock $sys_clock]
set crossings {}
if {[llength $link_clock_list] > 0} {
  set slot_from [smp_cells_matching $link_registers *ram2c_word_r*]
  set pulse_to [smp_cells_matching $link_registers *pulse*sync_meta_r*]
  set hold_from [smp_cells_matching $link_registers {*lrx_hold_r* *lrx_count_hold* *.lnk_count* lnk_count*}]
  if {$::env(SMP_UNIT) eq ""} {
    set config_from [smp_cells_matching $sys_registers {*.lnk_wr_delay_r* *.cfg_wr_delay* cfg_wr_delay*
      *.lock_loss_r* *.cfg_lock_loss* cfg_lock_loss* *.lnk_prbs15_r* *.cfg_prbs15* cfg_prbs15*}]
    lappend crossings slot $slot_from $sys_clock
    lappend crossings pulse $sys_clock $pulse_to
    lappend crossings config $config_from $link_clock_list
    lappend crossings hold $hold_from $sys_clock
  } else {
    lappend crossings slot $slot_from $sys_clock
    lappend crossings pulse [get_ports tim_align_pulse] $pulse_to
    lappend crossings config [get_ports {cfg_wr_delay* cfg_lock_loss* cfg_prbs15*}] $link_clock_list
    lappend crossings hold $hold_from [get_ports lnk_count*]
  }
}
foreach corner {WC BC} {
  foreach {name from to} $crossings {
    set paths 0
    set other 0
    set wns ""
    if {[llength $from] > 0 && [llength $to] > 0} {
      foreach path_end [find_timing_paths -from $from -to $to -path_delay max -corner $corner \
                          -group_path_count 100000 -endpoint_path_count 1] {
        incr paths
        if {![$path_end is_path_delay]} {
          incr other
        }
        set slack [sta::time_sta_ui [$path_end slack]]
        if {$wns eq "" || $slack < $wns} {
          set wns $slack
        }
      }
    }
    if {$wns eq ""} {
      set wns 0.0
    }
    puts $report [format "cdc %s %s paths %d other %d wns %.1f" $corner $name $paths $other $wns]
  }
}

# Size from the database: instances, their area and the share of the core.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "ENDCAP"} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "design cells %d" $cells]
puts $report [format "design area %.1f" $cell_area]
puts $report [format "design utilization %.1f" \
  [expr {$core_area > 0 ? 100.0 * $cell_area / $core_area : 0.0}]]

# Endpoints without a clock or an output delay.
sta::redirect_string_begin
check_setup -unconstrained_endpoints
set check_text [sta::redirect_string_end]
set unconstrained 0
regexp {There (?:is|are) ([0-9]+) unconstrained endpoint} $check_text -> unconstrained
puts $report [format "unconstrained %d" $unconstrained]

# Signal nets with more than one pin and no wire.
if {$::env(SMP_STA_STAGE) eq "route" || $::env(SMP_STA_STAGE) eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK" && [$net getSigType] ne "RESET"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report [format "route unrouted %d" $unrouted]
}
close $report

# WORST ENDPOINT OF EACH PATH GROUP
foreach corner {WC BC} {
  puts "corner $corner setup"
  report_checks -path_delay max -corner $corner -group_path_count 1 -format end
  puts "corner $corner hold"
  report_checks -path_delay min -corner $corner -group_path_count 1 -format end
}

# WORST SETUP ENDPOINT OF EACH UNIT
# Flattened names keep the instance path, so a unit is the cells under its
# instance name. The slot path of the links ends in the frame monitors.
set units {}
if {$::env(SMP_UNIT) eq ""} {
  set units {u_sort u_mult u_overlap u_cand_dec u_out_fmt u_regs u_timing u_calib u_l1
              g_link*.u_link.u_mon g_link*.u_link.u_sbuf g_link*.u_link.u_rx}
}
foreach unit $units {
  set cells [get_cells -quiet "${unit}*"]
  puts "unit $unit: [llength $cells] cells"
  if {[llength $cells] > 0} {
    report_checks -path_delay max -corner WC -to $cells -format end -group_path_count 1
  }
}

# WORST SETUP PATH
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1
exit
