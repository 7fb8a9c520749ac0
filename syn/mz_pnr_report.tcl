# Layout sign-off figures

set report_file $::env(REPORTS_DIR)/6_mz_signoff.rpt
set channel [open $report_file w]

# Count the cells and the unrouted nets
set block [ord::get_db_block]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $channel "unrouted [$net getName]"
  }
}
puts $channel "cells $cells macros $macros"
puts $channel "nets $nets unrouted $unrouted"
close $channel

# Report the area
report_design_area >> $report_file

# Report the worst path of each group at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $report_file a]
    puts $channel "== corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 1 >> $report_file
  }
}
