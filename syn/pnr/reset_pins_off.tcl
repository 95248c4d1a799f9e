# Recovery and removal checks wait for the reset tree, which placement builds.
set reset_pins [all_registers -async_pins]
if { [llength $reset_pins] > 0 } {
  set_false_path -to $reset_pins
}
