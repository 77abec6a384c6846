set signoff_report $::env(REPORTS_DIR)/6_signoff.rpt
set signoff_paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $signoff_report w]
close [open $signoff_paths w]

proc signoff_line {file_name text} {
  set file [open $file_name a]
  puts $file $text
  close $file
}

# worst slack by corner
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    signoff_line $signoff_report "$check $corner"
    report_checks -path_delay $path_delay -corner $corner -format slack_only -digits 1 \
      >> $signoff_report
    report_checks -path_delay $path_delay -corner $corner -format full_clock_expanded \
      >> $signoff_paths
  }
}

# nets with pins on both ends but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line $signoff_report "unrouted $unrouted"
