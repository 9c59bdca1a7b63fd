+define+OUS_TB_2R
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tb/targets
-f rtl/ous_2r.f
dv/tb/targets/ous_instant_pkg.sv
dv/tb/targets/ous_instant_mon.sv
dv/tb/targets/ous_tgt_tb.sv
