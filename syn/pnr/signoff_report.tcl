# Sign-off figures of the finished layout, read by check_reports.py

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# routing
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "nets $signal_nets without_wire $open_nets"
puts $report "design_is_routed [design_is_routed]"

# slack at each corner, after extraction
foreach corner $::env(CORNERS) {
  puts $report "setup $corner [format %.4f [worst_slack -max -corner $corner]]"
  puts $report "hold $corner [format %.4f [worst_slack -min -corner $corner]]"
}

# area and cells
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && ![$master isEndCap] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "die %.1f %.1f %.0f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}] $die_area]
puts $report [format "core %.1f %.1f %.0f" \
  [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}] $core_area]
puts $report [format "cells %d %.0f" $cells $cell_area]
puts $report [format "macros %d %.0f" $macros $macro_area]
puts $report [format "utilization %.4f" [expr {$cell_area / ($core_area - $macro_area)}]]
close $report
