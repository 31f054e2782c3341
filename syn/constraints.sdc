# Times in ps and loads in fF, the units of the standard-cell library.

# CLOCK
set period 1876
create_clock -name clk -period $period [get_ports clk]

# PORT BUDGETS
# The logic beyond the ports takes a fifth of the period on the late side. On
# the early side an input changes no sooner than 40 ps after the edge, and the
# register beyond an output needs its data held 20 ps past the edge.
set io_max [expr {0.2 * $period}]
set in_min 40
set out_min -20

# rst_n is synchronous, so it is timed like any other data input.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
