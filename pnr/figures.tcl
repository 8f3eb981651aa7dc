# Layout figures for make pnr

set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# Slack by corner
puts $figures "time unit [sta::unit_scale_abbreviation time][sta::unit_suffix time]"
puts $figures [format "setup WC worst %.2f total %.2f" \
  [sta::worst_slack -max -scene WC] [sta::total_negative_slack -max -scene WC]]
puts $figures [format "setup BC worst %.2f total %.2f" \
  [sta::worst_slack -max -scene BC] [sta::total_negative_slack -max -scene BC]]
puts $figures [format "hold BC worst %.2f total %.2f" \
  [sta::worst_slack -min -scene BC] [sta::total_negative_slack -min -scene BC]]
puts $figures [format "hold WC worst %.2f total %.2f" \
  [sta::worst_slack -min -scene WC] [sta::total_negative_slack -min -scene WC]]

# Count cells apart from fill and taps, and their area
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}
set cells 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set flops [llength [all_registers -edge_triggered -cells]]
set latches [llength [all_registers -level_sensitive -cells]]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area [expr {$cell_area / $dbu / $dbu}]
puts $figures "cells $cells flops $flops latches $latches"
puts $figures [format "core area %.1f um2 cell area %.1f um2 utilization %.2f %%" \
  $core_area $cell_area [expr {100.0 * $cell_area / $core_area}]]

# Count signal nets with pins but no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $figures "unrouted net [$net getName]"
    }
  }
}
puts $figures "unrouted nets $unrouted"
puts $figures "end"
close $figures
