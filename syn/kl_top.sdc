# Timing constraints of kl_top and of each layout unit (times in ps, the unit of the ASAP7 cell libraries)

set clk_period 3000

# Port budgets, a fifth of the period outside the block
set input_max  600
set input_min  50
set output_max 600
set output_min -50

create_clock -name clk -period $clk_period [get_ports clk]

# Inputs, the synchronous reset included
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs

# Outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset before placement
# rst_n is synchronous, so its paths end at data pins and have no recovery or removal check. Until
# placement it is one unbuffered net to every register, and its delay there says nothing about the
# layout, so we cut its paths for synthesis, floorplan and placement. The layout flow takes this
# false path back before clock tree synthesis (reset_timing.tcl), once placement has buffered the
# net, and from then on rst_n is timed like any other input, with the budgets above, at both corners.
set_false_path -from [get_ports rst_n]
