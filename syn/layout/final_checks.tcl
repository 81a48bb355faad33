# Reports for the layout checks

set check_dir $::env(REPORTS_DIR)/checks
file mkdir $check_dir

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields {slew cap input net fanout} > $check_dir/worst_${delay}_$corner.rpt
    report_checks -path_delay $delay -corner $corner -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 > $check_dir/failing_${delay}_$corner.rpt

    # Report the port paths, whose external delays differ for min and max
    report_checks -from [all_inputs -no_clocks] -path_delay $delay -corner $corner \
      -format full > $check_dir/inputs_${delay}_$corner.rpt
    report_checks -to [all_outputs] -path_delay $delay -corner $corner \
      -format full > $check_dir/outputs_${delay}_$corner.rpt
  }
}

# Count the signal nets that have no wire
set net_count 0
set unrouted_count 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    incr unrouted_count
  }
}
set channel [open $check_dir/routing.rpt w]
puts $channel "nets $net_count"
puts $channel "unrouted $unrouted_count"
close $channel

# Count the cells, macros and area
set cell_count 0
set macro_count 0
set macro_area 0.0
set cell_area 0.0
set block [ord::get_db_block]
set units [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / $units / $units}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / $units / $units}]
set channel [open $check_dir/design.rpt w]
puts $channel "cells $cell_count"
puts $channel "macros $macro_count"
puts $channel [format "cell_area %.1f" $cell_area]
puts $channel [format "macro_area %.1f" $macro_area]
puts $channel [format "core_area %.1f" $core_area]
close $channel
