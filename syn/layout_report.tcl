# ============================================================================
# layout_report.tcl : Per-corner timing and wiring of the routed unit
# ============================================================================

set layout_report $::env(REPORTS_DIR)/6_layout.rpt
set path_count    10
file delete -force $layout_report

proc layout_section {file title} {
  set stream [open $file a]
  puts $stream "==== $title"
  close $stream
}

proc layout_line {file text} {
  set stream [open $file a]
  puts $stream $text
  close $stream
}

# ---- Cells and area ----
# Fillers and tap cells are left out of both figures
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set cell_count 0
set cell_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
layout_section $layout_report "cells"
layout_line    $layout_report "cells $cell_count"
layout_line    $layout_report [format "area %.1f" $cell_area]

# ---- Unrouted nets ----
# A signal net with two or more pins and no wire is unrouted
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
layout_section $layout_report "wiring"
layout_line    $layout_report "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  layout_line $layout_report "unrouted_net $name"
}

# ---- Timing by corner ----
# Setup and hold are reported for each corner on its own, because the
# flow's summary takes the worst over both.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    layout_section $layout_report "$check $corner"
    report_checks -corner $corner -path_delay $delay -group_path_count $path_count \
      -format full -digits 1 >> $layout_report
  }
}
layout_section $layout_report "end"
