# the flow sources this inside a procedure, so the file name is kept global
set ::report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $::report_file w]
close $report

proc section {name} {
  set report [open $::report_file a]
  puts $report "\n### $name"
  close $report
}

# worst path of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    section "$check $corner"
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format full \
      -digits 1 >> $::report_file
  }
}

# slew, capacitance and fanout limits
section "limits"
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $::report_file

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
section "unrouted nets"
set report [open $::report_file a]
puts $report "unrouted_nets $unrouted"
close $report
