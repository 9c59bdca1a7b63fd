# Timing through the registers' clear and preset arcs, for the assertion of
# the synchronized reset at the output ports. The setting is not saved with
# the design or its SDC, so every step from clock tree synthesis on sets it
# again before it times anything. The flow sources this file inside a
# procedure, so the variable is named in the global namespace.
set ::sta_preset_clear_arcs_enabled 1
