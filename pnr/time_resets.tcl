# Recovery and removal of the synchronized reset, timed from clock tree
# synthesis on. syn/ous.sdc leaves them out until the placer has buffered the
# reset net. The false path from the rst_n port stays.
set reset_pins [all_registers -async_pins]
unset_path_exceptions -to $reset_pins
unset_path_exceptions -through $reset_pins
