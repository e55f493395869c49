# Resets are not buffered before placement, so a floorplan times data pins only.
if {$::env(SMP_STA_STAGE) eq "floorplan"} {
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

# WORST SETUP PATH
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1
exit
