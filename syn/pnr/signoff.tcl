# Sign-off figures of the routed layout, one "name value" line each

set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_path w]
set block [ord::get_db_block]

# Cells and area
# Fillers, decaps and taps are placed by the flow and carry no logic, so they
# are counted apart from the netlist's cells.
set cell_count 0
set cell_area 0.0
set macro_count 0
set macro_area 0.0
set physical_count 0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macro_count
      set macro_area [expr {$macro_area + $area}]
    }
    CORE_SPACER -
    CORE_WELLTAP -
    CORE_ANTENNACELL -
    ENDCAP* {
      incr physical_count
    }
    default {
      incr cell_count
      set cell_area [expr {$cell_area + $area}]
    }
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

puts $signoff "section cells"
puts $signoff "cells $cell_count"
puts $signoff "macros $macro_count"
puts $signoff "physical_cells $physical_count"
puts $signoff [format "cell_area_um2 %.2f" $cell_area]
puts $signoff [format "macro_area_um2 %.2f" $macro_area]
puts $signoff [format "core_area_um2 %.2f" $core_area]
puts $signoff [format "die_area_um2 %.2f" $die_area]
puts $signoff [format "utilization_percent %.2f" \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Timing per corner
# Slack is in the library time unit, picoseconds on this platform.
puts $signoff "section timing"
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup_worst_slack_ps %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $signoff [format "setup_total_negative_slack_ps %s %.2f" $corner \
    [total_negative_slack -max -corner $corner]]
  puts $signoff [format "hold_worst_slack_ps %s %.2f" $corner [worst_slack -min -corner $corner]]
  puts $signoff [format "hold_total_negative_slack_ps %s %.2f" $corner \
    [total_negative_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 100 -sort_by_slack \
    -format end > $::env(REPORTS_DIR)/6_signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 100 -sort_by_slack \
    -format end > $::env(REPORTS_DIR)/6_signoff_hold_$corner.rpt
  report_checks -path_delay max -corner $corner -group_path_count 3 -sort_by_slack \
    -fields {slew cap fanout} -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_setup_paths_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 3 -sort_by_slack \
    -fields {slew cap fanout} -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_hold_paths_$corner.rpt
}

# Routing
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "section routing"
puts $signoff "unrouted_nets $unrouted"
puts $signoff "design_is_routed [expr {[design_is_routed] ? 1 : 0}]"
close $signoff
