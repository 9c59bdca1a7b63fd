// Top-level testbench on a netlist: of the bound checkers only the one on the ports, which needs no RTL
+incdir+rtl/include
+incdir+dv/tb/model
+incdir+dv/tb
dv/macro/fakeregfile_64x64.v
dv/macro/fakeram7_256x32.v
dv/tb/model/ous_model_pkg.sv
dv/tb/targets/ous_instant_pkg.sv
dv/tb/ous_sys_if.sv
dv/tb/ous_adc_if.sv
dv/tb/ous_gate_if.sv
dv/tb/ous_apb_if.sv
dv/tb/ous_axis_if.sv
dv/tb/ous_tb_pkg.sv
dv/tb/ous_tb_top.sv
dv/sva/ous_port_hold_chk.sv
