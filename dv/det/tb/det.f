-f rtl/ous_det.f
+incdir+rtl/include
+incdir+dv/det/tb
dv/sva/ous_port_hold_chk.sv
-f dv/sva/ous_det_sva.f
dv/tb/ous_sys_if.sv
dv/tb/ous_apb_if.sv
dv/tb/ous_axis_if.sv
dv/det/tb/ous_det_in_if.sv
dv/det/tb/ous_det_probe_if.sv
dv/det/tb/ous_det_model_pkg.sv
dv/det/tb/ous_det_timing_pkg.sv
dv/det/tb/ous_det_tb_pkg.sv
dv/det/tb/ous_det_tb_top.sv
