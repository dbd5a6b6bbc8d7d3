# One 333 MHz clock, units in ps
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Ports are registered on the far side, so we allow 10% of the period each way
set io_max [expr {$clk_period * 0.10}]
set io_min 30
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
