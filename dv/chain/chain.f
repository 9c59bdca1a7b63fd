+incdir+rtl/include
+incdir+dv/tb/model
+incdir+dv/tb
+incdir+dv/det/tb
+incdir+dv/chain
-f rtl/ous_1r.f
rtl/ous_det_fifo.v
rtl/ous_det_in.v
rtl/ous_det_out.v
rtl/ous_det_regs.v
rtl/ous_det_prof.v
rtl/ous_det_ctl.v
rtl/ous_det_sbuf.v
rtl/ous_det_bmu.v
rtl/ous_det_acs.v
rtl/ous_det_lifo.v
rtl/ous_det_llr.v
rtl/ous_det_obuf.v
rtl/ous_det_eng_seq.v
rtl/ous_det_eng.v
rtl/ous_det.v
-f dv/sva/ous_sva.f
-f dv/sva/ous_det_sva.f
dv/tb/model/ous_model_pkg.sv
dv/tb/targets/ous_instant_pkg.sv
dv/tb/targets/ous_instant_mon.sv
dv/tb/ous_sys_if.sv
dv/tb/ous_adc_if.sv
dv/tb/ous_gate_if.sv
dv/tb/ous_apb_if.sv
dv/tb/ous_axis_if.sv
dv/det/tb/ous_det_in_if.sv
dv/det/tb/ous_det_probe_if.sv
dv/tb/ous_tb_pkg.sv
dv/det/tb/ous_det_model_pkg.sv
dv/det/tb/ous_det_timing_pkg.sv
dv/det/tb/ous_det_tb_pkg.sv
dv/chain/ous_chain_pkg.sv
dv/chain/ous_chain_tb_top.sv
