# Figures for the layout check, written after the final extraction.
set report_path $::env(REPORTS_DIR)/signoff.rpt
set paths_path $::env(REPORTS_DIR)/signoff_paths.rpt
set block [ord::get_db_block]

# INSTANCES
set instance_count 0
set macro_count 0
foreach instance [$block getInsts] {
  incr instance_count
  if { [[$instance getMaster] isBlock] } {
    incr macro_count
  }
}

# ROUTING
# A signal net with two or more pins and no wire is open.
set net_count 0
set open_count 0
foreach net [$block getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set pin_count [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pin_count < 2 } {
    continue
  }
  incr net_count
  if { [$net getWire] eq "NULL" } {
    incr open_count
  }
}

set report [open $report_path w]
puts $report "== instances"
puts $report "instances $instance_count"
puts $report "macros $macro_count"
puts $report "== routing"
puts $report "nets $net_count"
puts $report "open $open_count"
close $report

# TIMING
set paths [open $paths_path w]
close $paths
foreach corner $::env(CORNERS) {
  foreach side { max min } {
    set report [open $report_path a]
    puts $report "== timing $corner $side"
    close $report
    report_checks -corner $corner -path_delay $side -group_path_count 1 \
      -format end >> $report_path
    report_checks -corner $corner -path_delay $side -group_path_count 5 \
      -format full_clock >> $paths_path
  }
}

# RESET PATHS
# Recovery and removal from rst_ni to the clear and preset pins. Where the port
# is a false path the report finds no path.
set reset_path $::env(REPORTS_DIR)/signoff_reset.rpt
set reset [open $reset_path w]
close $reset
foreach corner $::env(CORNERS) {
  foreach side { max min } {
    set reset [open $reset_path a]
    puts $reset "== rst_ni $corner $side"
    close $reset
    report_checks -corner $corner -path_delay $side -from [get_ports rst_ni] \
      -to [all_registers -async_pins] -format full_clock >> $reset_path
  }
}
