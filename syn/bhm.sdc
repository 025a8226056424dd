# 575 MHz, in ps like the ASAP7 libraries
set clock_period 1740
create_clock -name clk -period $clock_period [get_ports i_clk]

# every port faces a flop of a neighbouring unit on the same clock tree. the port delays are
# taken from the clock pin of one of the block's own flops, so that after clock tree synthesis
# they carry that corner's insertion delay, as the neighbour's flop does. a single delay from the
# ideal clock missed hold at the slow corner, where the insertion delay is 75 ps longer
set launch_names {}
foreach flop [get_cells -hierarchical -filter "ref_name =~ DFF*"] {
  lappend launch_names [get_full_name $flop]
}
set launch_pin [get_pins [lindex [lsort $launch_names] 0]/CLK]

# the maximum covers the neighbour's clock-to-output time and wire at the slow corner. the
# minimum is the fast-corner clock-to-output time of a DFFHQNx1 (35 ps), with no wire
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $launch_pin -max 350 $inputs
set_input_delay -clock clk -reference_pin $launch_pin -min 35 $inputs

# outputs leave 350 ps for wire and setup in the receiving unit, and hold for its flop
set_output_delay -clock clk -reference_pin $launch_pin -max 350 [all_outputs]
set_output_delay -clock clk -reference_pin $launch_pin -min -10 [all_outputs]
