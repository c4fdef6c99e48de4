# Timing constraints for cbg_top and for each unit synthesized on its own.
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 cells.

set clock_period 3000

# Port budgets
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Reset input
set_input_delay -clock clk -max $input_delay_max [get_ports rst_n]
set_input_delay -clock clk -min $input_delay_min [get_ports rst_n]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 2 [all_outputs]

# The reset net has no buffer tree before placement, so its recovery and
# removal checks are cut here and left to the layout after clock tree synthesis.
set_false_path -to [all_registers -async_pins]
