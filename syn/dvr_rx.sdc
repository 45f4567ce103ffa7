# Dover-RX timing constraints, one 60 MHz clock

set clk_name core_clock
set clk_port_name clk
set clk_period 16.667

# Port budgets as a fraction of the period
set input_max_pct 0.2
set input_min_pct 0.02
set output_max_pct 0.2
set output_min_pct 0.0

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max [expr {$clk_period * $input_max_pct}] -clock $clk_name $data_inputs
set_input_delay -min [expr {$clk_period * $input_min_pct}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $output_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {$clk_period * $output_min_pct}] -clock $clk_name [all_outputs]
