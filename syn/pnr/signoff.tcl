# Sign-off figures of a routed unit

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count cells and area, without fill, tap and other physical-only cells
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report "signoff: cells $cells"
puts $report "signoff: macros $macros"
puts $report [format "signoff: area %.1f" $area]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signoff: unrouted $unrouted"

# Report the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "signoff: setup %s %.1f" $corner $setup]
  puts $report [format "signoff: hold %s %.1f" $corner $hold]
}

# List ports without a minimum or maximum delay
close $report
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $report_file

# Keep the worst paths of each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set path_file $::env(REPORTS_DIR)/6_signoff_${corner}_${delay}.rpt
    report_checks -path_delay $delay -corner $corner -format full -fields {slew fanout} \
      -group_path_count 3 > $path_file
  }
}
puts "signoff: figures in $report_file"
