# 575 MHz, in ps like the ASAP7 libraries
set clock_period 1740
create_clock -name clk -period $clock_period [get_ports i_clk]

# every port faces a flop of a neighbouring unit: the maximum covers its clock-to-output time
# and wire at the slow corner. the minimum adds to its fast-corner clock-to-output time (35 ps)
# its clock insertion delay, because it sits on the same clock tree as the capturing flops,
# which see the propagated clock. 125 ps is the smallest fast-corner insertion delay in the
# clock tree of the error unit, the smallest block
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 350 $inputs
set_input_delay -clock clk -min 160 $inputs

# outputs leave 350 ps for wire and setup in the receiving unit, and hold for its flop
set_output_delay -clock clk -max 350 [all_outputs]
set_output_delay -clock clk -min -10 [all_outputs]
