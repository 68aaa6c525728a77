# ============================================================================
# synth.tcl : Full-design synthesis with timing reports
# ============================================================================

lassign $argv list top sdc out reset threads path_count libraries dont_use

# ---- File list ----
set includes {}
set files    {}
set handle   [open $list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } else {
    lappend files $line
  }
}
close $handle

# ---- Libraries and design ----
read_liberty {*}$libraries
set_dont_use $dont_use
read_rtl {*}$includes {*}$files
set_reset_inputs $reset
set_design_rules -same_polarity
set_thread_count $threads
link_design $top
read_sdc $sdc

# ---- Synthesis ----
synthesize
write_netlist $out/$top.v

# ---- Reports ----
report_results
report_results                                             > $out/results.txt
report_cell_usage                                          > $out/cells.txt
report_estimate -path_count 4                              > $out/estimate.txt
report_checks -path_count $path_count -format end          > $out/endpoints.txt
report_checks -path_count $path_count                      > $out/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/failing.txt
report_checks -to [all_registers -async_pins] -path_count 4 > $out/reset.txt
