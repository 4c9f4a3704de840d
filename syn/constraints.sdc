# Sawfish-LSU timing constraints

# Core clock, 384 MHz (ASAP7 times are in picoseconds)
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port groups. rst_ni is timed like a data input, because its release
# comes from a flop of the core's reset synchronizer, so the recovery and
# removal checks of every flop with an asynchronous reset are timed.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The core and the L2 keep 30% of the cycle (781 ps) on their side of every
# port for their own flop or port logic and the wire to the LSU, so the LSU
# keeps 70% for the logic between a port and its first or last flop.
set io_max [expr {round($clk_period * 0.30)}]

# A neighbor's input may change 1% of the cycle (26 ps) after the edge,
# which is less than the fastest ASAP7 flop clock-to-output at the fast
# corner (about 34 ps), so hold at an input assumes no logic in front.
set input_min [expr {round($clk_period * 0.01)}]

# A neighbor's flop needs an output held 1% of the cycle (26 ps) past the
# edge, for its hold time and the clock skew between the blocks.
set output_min [expr {-round($clk_period * 0.01)}]

# Time the ports from the clock at one flop of the block rather than from
# the clock source. The neighbouring flops hang on the same clock tree, so
# after clock tree synthesis a port sees the insertion delay that the
# block's own flops see. Without the reference every input that reaches a
# flop directly needs as much hold delay as the whole tree. Before clock
# tree synthesis the clock is ideal and the reference adds nothing. A macro
# clock pin is passed over because the macros have their own clock arcs.
set io_reference {}
foreach clock_pin [all_registers -clock_pins] {
  set master [get_property [get_cells -of_objects $clock_pin] ref_name]
  if { ![string match "fake*" $master] } {
    set io_reference $clock_pin
    break
  }
}

# Input and output delays
set_input_delay -clock clk -max $io_max -reference_pin $io_reference $data_inputs
set_input_delay -clock clk -min $input_min -reference_pin $io_reference $data_inputs
set_output_delay -clock clk -max $io_max -reference_pin $io_reference $data_outputs
set_output_delay -clock clk -min $output_min -reference_pin $io_reference $data_outputs
