# Times in ps, the unit of the ASAP7 cell libraries.

# CLOCK
set clock_period 2600
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT BUDGETS
# A unit of the transmit beamformer gets the block's port budget on every port, a fifth of
# the period outside it.
set input_delay_max  [expr {$clock_period / 5}]
set input_delay_min  50
set output_delay_max [expr {$clock_period / 5}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# RESET
# A unit takes rst_ni from the reset synchronizer of the top, a clk_i register, so rst_ni
# keeps the input delays above and is timed to every clear pin.
