current_design ag_interp

set clk_name core_clock
set clk_period 2350
set input_max_pct 0.20
set output_max_pct 0.20

create_clock -name $clk_name -period $clk_period [get_ports clk]

# Unit ports face registers of the neighbouring units.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max [expr {$clk_period * $input_max_pct}] -clock $clk_name $data_inputs
set_input_delay -min 0 -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $output_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]

# The reset synchronizer releases rst_n, and before placement its net is unbuffered.
set_false_path -from [get_ports rst_n]
