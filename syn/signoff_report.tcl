# Sign-off figures of a routed unit, one per line, for the layout summary

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and macros, without fill, decap and tap cells
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type in {CORE_SPACER CORE_WELLTAP} || [string match ENDCAP* $type]} {
    continue
  }
  if {$type eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $report "unrouted $unrouted"
close $report

# Reset paths, timed since clock tree synthesis
report_checks -from [get_ports rst_n] -path_delay min_max -format end -group_path_count 4 \
  > $::env(REPORTS_DIR)/6_reset_paths.rpt
