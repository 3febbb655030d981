# Sign-off figures of the routed design for pnr_report.py

set report_dir $::env(REPORTS_DIR)

# worst path and every failing endpoint, per corner and check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set base $report_dir/erf_${check}_$corner
    report_checks -corner $corner -path_delay $delay -group_path_count 1 -format end > $base.rpt
    report_checks -corner $corner -path_delay $delay -slack_max 0 -group_path_count 100000 -format end \
      > ${base}_failing.rpt
  }
}

# Signal nets that join two or more pins but carry no wire are open.
set nets 0
set open_nets {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend open_nets [$net getName]
  }
}
set handle [open $report_dir/erf_nets.rpt w]
puts $handle "signal nets $nets"
puts $handle "nets without wires [llength $open_nets]"
foreach name $open_nets {
  puts $handle "open $name"
}
close $handle

