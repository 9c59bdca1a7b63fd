// Reset bench on the ous_1r RTL
-f rtl/ous_1r.f
dv/gate/ous_gate_reset_tb.sv
