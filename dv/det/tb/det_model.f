+incdir+rtl/include
+incdir+dv/det/tb
dv/det/tb/ous_det_model_pkg.sv
dv/det/tb/tb_det_model_selftest.sv
