# Ouessant-RC timing constraints, ASAP7 units (ps)
set clk_period 3000
set in_max 600
set in_min 50
set out_max 600
set out_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Inputs and outputs are registered at the block edge, so a fifth of the
# cycle is left to the surrounding logic on either side.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset is released through the synchronizer, so only its removal at
# the first flop matters; the asynchronous assertion is not timed.
set_false_path -from [get_ports rst_n]
