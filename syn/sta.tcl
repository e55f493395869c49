# Resets are not buffered before placement, so earlier stages time data pins only.
if {$::env(SMP_STA_STAGE) ne "route"} {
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
foreach unit {u_sort u_mult u_overlap u_cand_dec u_out_fmt u_regs u_timing u_calib u_l1
              g_link*.u_link.u_mon g_link*.u_link.u_sbuf g_link*.u_link.u_rx} {
  set cells [get_cells -quiet "${unit}*"]
  puts "unit $unit: [llength $cells] cells"
  if {[llength $cells] > 0} {
    report_checks -path_delay max -corner WC -to $cells -format end -group_path_count 1
  }
}

# WORST SETUP PATH
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1
exit
