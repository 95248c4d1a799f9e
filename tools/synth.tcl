# ARGUMENTS
set top ""
set file_list ""
set sdc_file ""
set netlist ""
set report_dir ""
set threads 1
set libs {}
set dont_use {}
set parameters {}
set aim ""

set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option]
  if {[regexp {^-G(.+=.*)$} $option -> parameter]} {
    lappend parameters $parameter
    continue
  }
  if {[llength $words] == 0} {
    error "synth.tcl: $option needs a value"
  }
  set words [lassign $words value]
  switch -- $option {
    -top      { set top $value }
    -f        { set file_list $value }
    -sdc      { set sdc_file $value }
    -o        { set netlist $value }
    -reports  { set report_dir $value }
    -threads  { set threads $value }
    -lib      { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -G        { lappend parameters $value }
    -aim      { set aim $value }
    default   { error "synth.tcl: unknown option $option" }
  }
}
foreach {name value} [list -top $top -f $file_list -sdc $sdc_file -o $netlist -reports $report_dir] {
  if {$value eq ""} {
    error "synth.tcl: $name is missing"
  }
}
file mkdir $report_dir

# FILE LIST
# Only plain file names and +incdir+ are expected in the project's lists.
set sources {}
set include_dirs {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+?)\+?$} $line -> dir]} {
    lappend include_dirs $dir
  } elseif {[string match "-*" $line] || [string match "+*" $line]} {
    error "synth.tcl: $file_list: cannot read '$line'"
  } else {
    lappend sources $line
  }
}
close $list_channel

# LIBRARIES
# The cell libraries come first because the first library sets the time unit.
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set_thread_count $threads

# DESIGN
set read_options [list -top $top]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

# Registers keep their polarity so that the equivalence check can pair them.
set_design_rules -same_polarity
read_sdc $sdc_file
# Area recovery lands the estimate within a few ps of the period, on either side, so the
# full block aims inside it to keep a margin for layout.
if {$aim ne ""} {
  set_layout_estimate -figures [list aim $aim]
}
synthesize

# REPORTS
report_results > $report_dir/results.rpt
report_cell_usage -flat > $report_dir/cells.rpt
report_memories > $report_dir/memories.rpt
report_estimate -path_count 4 > $report_dir/estimate.rpt
report_checks -path_count 20 > $report_dir/paths.rpt
report_checks -path_count 5000 -format end > $report_dir/endpoints.rpt
report_check_types > $report_dir/drv.rpt

set macro_channel [open $report_dir/macros.rpt w]
foreach cell [get_cells -filter "is_macro == true"] {
  puts $macro_channel "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macro_channel

write_netlist $netlist
