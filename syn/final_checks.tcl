# Final layout checks per corner

set reports $::env(REPORTS_DIR)

# Report the worst path and every failing endpoint of each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set name $reports/6_corner_${corner}_${delay}
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits \
      -group_path_count 1 > ${name}_worst.rpt
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 > ${name}_failing.rpt
  }
}

# Count logic cells, registers and macros
set block [ord::get_db_block]
set macros {}
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict set macros [$master getName] 1
    incr macro_count
  } elseif {[$master getType] eq "CORE"} {
    incr cell_count
  }
}
set register_count 0
foreach cell [all_registers -cells] {
  if {![dict exists $macros [get_property $cell ref_name]]} {
    incr register_count
  }
}

# Count signal nets with two or more pins and no wire
set net_count 0
set unrouted_count 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    incr unrouted_count
  }
}

set counts [open $reports/6_design_counts.rpt w]
puts $counts "cells $cell_count"
puts $counts "registers $register_count"
puts $counts "macros $macro_count"
puts $counts "routed_nets [expr {$net_count - $unrouted_count}]"
puts $counts "unrouted_nets $unrouted_count"
close $counts
