# times in picoseconds and loads in femtofarads, the units of the ASAP7 cell libraries
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port budgets
set input_max [expr {0.3 * $clock_period}]
set input_min 50
set output_max [expr {0.3 * $clock_period}]
set output_min 0

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# rst_n is asserted asynchronously and released through the reset synchronizer, whose
# first flop is allowed to go metastable, so no timed path starts at the port
set_false_path -from [get_ports rst_n]
