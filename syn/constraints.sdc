set clk_period 2500
set io_max [expr {0.3 * $clk_period}]
set io_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# The resets get the same budget because both are deasserted synchronously
# to clk and the raw pins also gate the port handshakes.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
