# Times in ps and loads in fF, the units of the standard-cell library.

# CLOCK
set period 1876
create_clock -name clk -period $period [get_ports clk]

# PORT BUDGETS
# The logic beyond the ports takes a fifth of the period on the late side.
set io_max [expr {0.2 * $period}]

# The neighbours on either side of the ports run on the same clock, and their
# registers see it after a tree like our own. The early side of every port
# therefore counts from the clock at one of our registers (the controller
# state), which follows the tree at both corners. Counted from the ideal edge,
# every input path was padded by the whole tree in hold repair, and a fixed
# figure fits only one corner. Before the tree is built the pin sees the ideal
# edge.
set neighbour_clock [lindex [get_pins u_ctrl/state*/CLK] 0]

# An input changes no sooner than 30 ps after that clock, just below the
# fastest clock-to-Q of the library's flops at BC (34 ps). The register beyond
# an output needs its data held 20 ps past it.
set in_min 30
set out_min -20

# rst_n is synchronous, so it is timed like any other data input.
set data_inputs [all_inputs -no_clocks]

# The late side of the inputs counts from the same clock. Counted from the ideal
# edge, it fell below the early side at WC once the tree reached that register
# more than 345 ps after the edge, and hold repair after global routing then put
# thousands of buffers on paths that met hold. The late side of the outputs
# stays on the ideal edge, which is the stricter of the two.
set_input_delay -clock clk -max $io_max -reference_pin $neighbour_clock $data_inputs
set_input_delay -clock clk -min $in_min -reference_pin $neighbour_clock $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min -reference_pin $neighbour_clock [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
