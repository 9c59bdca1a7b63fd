`verilator_config
// The include files hold the widths and fields of every unit, and each
// unit includes them inside its body, so every unit leaves most unused.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'OUS_*"
