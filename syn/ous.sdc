# Ouessant-RC timing constraints, ASAP7 units (ps)
set clk_period 3000

# Ports
# The neighbours launch and capture on the same 333 MHz clock from
# registers at their own edge, so each side keeps a fifth of the cycle for
# its clock-to-out or setup and its wire.
set in_max 600
set out_max 600
# The fastest neighbour register and the shortest wire still take 50 ps
# before a new value reaches our port, and the neighbour's hold time is
# covered by the same 50 ps on the way out.
set in_min 50
set out_min 50

create_clock -name clk -period $clk_period [get_ports clk]
# Setup keeps 60 ps for cycle-to-cycle jitter, skew and extraction error.
# Hold launches and captures on the same edge, where the jitter cancels, so
# it keeps 20 ps for skew and the error of the extracted wires alone.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $in_max -clock clk $inputs
set_input_delay -min $in_min -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The rst_n port reaches nothing but the data pin of the reset
# synchronizer's first stage. It may come from logic that is not on clk,
# an asynchronous input that the synchronizer is there to take, so the path
# is not timed.
set_false_path -from [get_ports rst_n]

# Until placement the synchronized reset reaches every register on one
# unbuffered net, so only data pins are timed there. Once the net is
# buffered the layout flow puts back the recovery and removal checks, and
# times the reset's assertion through the registers to the output ports
# (pnr/time_resets.tcl).
set reset_pins [all_registers -async_pins]
set_false_path -to $reset_pins
set_false_path -through $reset_pins
