set clk_period 2500
set io_max [expr {0.3 * $clk_period}]
set io_min 0

# a unit without a clock port (spw_write_hold, spw_plru) is timed port to port
# against a virtual clock of the same period.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

# port budgets
# the resets get the same budget because both are deasserted synchronously
# to clk and the raw pins also gate the port handshakes.
set data_inputs [all_inputs -no_clocks]

# port delays are taken from the clock at one of the design's own flops,
# because the logic on the far side of every port sits on the same clock
# tree. From the ideal edge, a minimum delay of zero would have to absorb the
# whole insertion delay as hold buffering on every input.
set flops [get_cells -quiet -filter "ref_name =~ DFF*"]
set reference {}
if {[llength $flops] > 0} {
  set reference [list -reference_pin \
    [lindex [get_pins -of_objects $flops -filter "name == CLK"] 0]]
}

set_input_delay -clock clk -max $io_max {*}$reference $data_inputs
set_input_delay -clock clk -min $io_min {*}$reference $data_inputs
set_output_delay -clock clk -max $io_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $io_min {*}$reference [all_outputs]
