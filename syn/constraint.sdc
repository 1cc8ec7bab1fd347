# CLOCK
# 320 MHz. ASAP7 libraries count time in picoseconds.
set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT BUDGETS
# The logic on the far side of a port takes 30% of the cycle, so a path
# through a unit from input to output still has 40%. A unit implemented
# alone therefore sees a path shared with its neighbour a little optimistic,
# and the top-level synthesis report times those paths whole. The minimum
# delays stand for the far flop's clock-to-output time at the fast corner.
set io_max [expr {$clock_period * 0.30}]
set io_min [expr {$clock_period * 0.02}]

set data_inputs [all_inputs -no_clocks]

# A unit's ports meet flops on the same clock tree as its own, so the input
# and output delays count from the clock at one of its registers, which
# follows the tree at each corner once it is built. Counted from the clock
# port, every flop that takes an input directly would fail hold by the whole
# insertion delay after CTS, and an output would pass hold with that delay
# to spare, so the far side's budget would never be enforced. A run without
# registers counts from the port.
set reference [lindex [all_registers -clock_pins] 0]
set reference_args {}
if { $reference ne "" } {
  set reference_args [list -reference_pin $reference]
}

set_input_delay -max $io_max -clock clk {*}$reference_args $data_inputs
set_input_delay -min $io_min -clock clk {*}$reference_args $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference_args [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk {*}$reference_args [all_outputs]

# The far side of every port is taken as one BUFx2, which drives each input
# and loads each output with its input pin (0.51 fF at WC, 0.58 fF at BC).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 0.58 [all_outputs]
