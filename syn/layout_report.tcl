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

# ---- Reset pins ----
# Every asynchronous set and clear pin must have a recovery and a removal
# check. Pins held by a tie cell, a driver without inputs, have none (the
# unused set pins of the clear flops), and are counted apart.
set async_pins {}
set tied_count 0
set untimed_recovery {}
set untimed_removal {}
foreach pin [all_registers -async_pins] {
  set tied 0
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set inputs [get_pins -quiet -of_objects [get_property $driver instance] -filter "direction == input"]
      if {[llength $inputs] == 0} {
        set tied 1
      }
    }
  }
  if {$tied} {
    incr tied_count
    continue
  }
  lappend async_pins $pin
  if {[get_property $pin slack_max] eq "INF"} {
    lappend untimed_recovery [get_full_name $pin]
  }
  if {[get_property $pin slack_min] eq "INF"} {
    lappend untimed_removal [get_full_name $pin]
  }
}
layout_section $layout_report "reset"
layout_line    $layout_report "async_pins [llength $async_pins]"
layout_line    $layout_report "tied_async_pins $tied_count"
layout_line    $layout_report "untimed_recovery [llength $untimed_recovery]"
layout_line    $layout_report "untimed_removal [llength $untimed_removal]"
foreach name [lrange [concat $untimed_recovery $untimed_removal] 0 19] {
  layout_line $layout_report "untimed_pin $name"
}

# ---- Timing by corner ----
# Each corner is reported on its own, because the flow's summary takes the
# worst over both. Recovery and removal get sections of their own, limited
# to the reset pins above.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    layout_section $layout_report "$check $corner"
    report_checks -corner $corner -path_delay $delay -group_path_count $path_count \
      -format full -digits 1 >> $layout_report
  }
  foreach {check delay} {recovery max removal min} {
    layout_section $layout_report "$check $corner"
    if {[llength $async_pins] > 0} {
      report_checks -corner $corner -path_delay $delay -to $async_pins \
        -group_path_count $path_count -format full -digits 1 >> $layout_report
    }
  }
}
layout_section $layout_report "end"
