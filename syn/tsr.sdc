# Tsurugi-TPC timing constraints of the decoder, the read detector and the retry engine, for synthesis and layout, ASAP7 units (ps, fF)
create_clock -name clk -period 2083 [get_ports clk]

# The neighbours' registers run on clk_ports, a copy of clk that launches and captures at the ports.
# Synthesis takes it as ideal. In layout it follows the clock tree to our registers, as it would in
# a chip whose tree is balanced across the block (pnr/README.rst).
create_clock -name clk_ports -period 2083
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# Port budgets, 30% of the period outside the block, 50 ps minimum
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 625 -clock clk_ports $data_inputs
set_input_delay -min 50 -clock clk_ports $data_inputs
set_output_delay -max 625 -clock clk_ports [all_outputs]
set_output_delay -min 50 -clock clk_ports [all_outputs]

# Neighbours: a BUFx2 drives every input, and every output drives four INVx1 inputs (0.6 fF each)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2.4 [all_outputs]
