set clk_period 2500

# a unit without a clock port (spw_write_hold, spw_plru) is timed port to port
# against a virtual clock of the same period.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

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

# drivers and loads
# an input is driven like the output buffer of its neighbour, and an output
# carries the neighbour's input buffer and about 25 um of wire (5 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 5 [all_outputs]

# maximum delays
# a laid-out unit takes its budgets from syn/budgets, which are derived from
# the synthesized top so that the two sides of every unit boundary add up
# to the period. The tops keep 30% of the period on each side of the chip
# boundary, and so does a unit port that its budget file does not name, so
# that no port is left untimed.
set budgets [file join $::env(REPO_ROOT) syn budgets $::env(DESIGN_NAME).sdc]
set_input_delay -clock clk -max [expr {0.3 * $clk_period}] {*}$reference $data_inputs
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] {*}$reference [all_outputs]
if {[file exists $budgets]} {
  source $budgets
}

# minimum delays
# zero from the reference clock pin composes across a boundary, because the
# driving flop's clock-to-output is never negative and the receiver pads its
# own hold from zero.
set_input_delay -clock clk -min 0 {*}$reference $data_inputs
set_output_delay -clock clk -min 0 {*}$reference [all_outputs]
