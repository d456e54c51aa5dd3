# Sign-off figures of the routed unit, on the final design with extracted parasitics
set report [open $::env(REPORTS_DIR)/7_check.txt w]

foreach corner $::env(CORNERS) {
  foreach {kind flag} {setup -max hold -min} {
    puts $report "$kind $corner [format %.2f [worst_slack $flag -corner $corner]]"
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

set die [$block getDieArea]
puts $report "die [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]"
puts $report "instances [llength [$block getInsts]]"

close $report

# Electrical limits, for the record
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/7_check_limits.rpt

drt::check_drc -output_file $::env(REPORTS_DIR)/7_check_drc.rpt
