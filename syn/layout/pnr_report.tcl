# Layout summary at each corner, after the final extraction

# Write worst and total slack of setup and hold at every corner
set summary_file $::env(REPORTS_DIR)/pnr_summary.txt
set summary [open $summary_file w]
puts "pnr_report: writing $summary_file"
foreach corner $::env(CORNERS) {
  set line "corner $corner"
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack $min_max -corner $corner]
    set total [total_negative_slack $min_max -corner $corner]
    append line [format " %s_wns %.2f %s_tns %.2f %s_worst %.2f" $check \
      [expr { min($worst, 0.0) }] $check $total $check $worst]
  }
  puts $summary $line
}

# Count signal nets with two or more pins and no wire, and sum the length
# of the routed signal wires
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
set wire_length 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [$net getWire] ne "NULL" } {
    set wire_length [expr { $wire_length + [[$net getWire] getLength] }]
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted"
puts $summary [format "wire_length %.1f" [expr { double($wire_length) / [$block getDbUnitsPerMicron] }]]

# Count cells and macros, and take the area and utilization of the core
set cells 0
set macros 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.2f" $cell_area]
puts $summary [format "core_area %.2f" $core_area]
puts $summary [format "utilization %.2f" [expr { 100.0 * $cell_area / $core_area }]]
close $summary
