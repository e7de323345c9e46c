# Read detector timing constraints, ASAP7 units (ps)
create_clock -name clk -period 2083 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: 30% of the period outside the block, 50 ps minimum
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 625 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 625 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
