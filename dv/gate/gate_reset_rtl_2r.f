// Reset bench on the ous_2r RTL
+define+OUS_GATE_2R
-f rtl/ous_2r.f
dv/gate/ous_gate_reset_tb.sv
