# Timing constraints for cbg_top and for each unit, in synthesis and layout.
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 cells.

set clock_period 3000

# Port budgets
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against a virtual copy of clk. The layout gives it the
# latency of the unit's own clock tree, because the registers of the
# neighbouring unit sit behind a tree like this one. Against the ideal clk,
# every input would miss hold by the whole insertion delay.
create_clock -name clk_ports -period $clock_period

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_ports -max $input_delay_max $data_inputs
set_input_delay -clock clk_ports -min $input_delay_min $data_inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]

# Reset input
set_input_delay -clock clk_ports -max $input_delay_max [get_ports rst_n]
set_input_delay -clock clk_ports -min $input_delay_min [get_ports rst_n]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 2 [all_outputs]
