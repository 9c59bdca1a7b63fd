// Reset bench on a netlist
+incdir+rtl/include
dv/macro/fakeregfile_64x64.v
dv/macro/fakeram7_256x32.v
dv/gate/ous_gate_reset_tb.sv
