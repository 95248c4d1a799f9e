# Times in ps, the unit of the ASAP7 cell libraries.

# CLOCK
set clock_period 2600
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT BUDGETS
# The block's ports face the ADC deframer, the AXI4-Lite interconnect and the
# stream sinks on clk_i. A unit laid out alone faces registers of its
# neighbours. Either side keeps a fifth of the period.
set input_delay_max  [expr {$clock_period / 5}]
set input_delay_min  50
set output_delay_max [expr {$clock_period / 5}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# ASYNCHRONOUS INPUTS
# rst_ni asserts asynchronously. Where the layout contains the reset
# synchronizer (u_reset_sync), rst_ni reaches only its two flip-flops, whose
# output is timed to every clear pin, so the port is a false path. A unit laid
# out alone takes rst_ni from the synchronizer of the block, a clk_i register,
# so there it keeps the input delays above and its recovery and removal checks.
# trig_i comes from another instrument through a two-flop synchronizer. A unit
# has no trig_i.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  puts "layout.sdc: reset synchronizer present, rst_ni is a false path"
  set_false_path -from [get_ports rst_ni]
} else {
  puts "layout.sdc: no reset synchronizer, rst_ni is timed"
}
foreach port [get_ports -quiet trig_i] {
  set_false_path -from $port
}
