+incdir+rtl/include
+incdir+dv/tb/model
dv/tb/model/ous_model_pkg.sv
dv/tb/model/tb_model_selftest.sv
