// Reset bench on the ous_2r netlist
+define+OUS_GATE_2R
+incdir+rtl/include
dv/macro/fakeregfile_64x64.v
dv/macro/fakeram7_256x32.v
dv/gate/ous_gate_reset_tb.sv
