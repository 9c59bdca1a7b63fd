`verilator_config
// The include files hold the widths and fields of every unit, and each
// unit includes them inside its body, so every unit leaves most unused.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'OUS_*"
// Most users of the shared adder take its sum alone and leave its carry
// and sign open. The NCO takes the carry and the sign as well, and a few of
// its adders only the sign.
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'carry'"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'sign'"
lint_off -rule PINCONNECTEMPTY -file "*ous_nco.v" -match "*empty reference: 'sum'"
