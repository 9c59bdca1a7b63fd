# The synchronized reset, timed from clock tree synthesis on, once the placer
# has buffered its net (syn/ous.sdc leaves it out until then). Recovery and
# removal checks time its release at every register's asynchronous pin. Its
# assertion is timed through the registers' clear and preset arcs, which
# are off by default, to every output port, because that is when a
# neighbour that is not reset with the block sees the reset. The constraints
# that each step writes carry the exceptions to the next, and
# pnr/reset_arcs.tcl sets the arcs again before each later step.
# The false path from the rst_n port stays.
source [file join [file dirname [info script]] reset_arcs.tcl]
set reset_pins [all_registers -async_pins]
unset_path_exceptions -to $reset_pins
unset_path_exceptions -through $reset_pins
# An assertion that reaches a register's data pin is not timed, because that
# register is in reset itself or holds no control state.
set_false_path -through $reset_pins -to [delete_from_list [all_registers -data_pins] $reset_pins]
