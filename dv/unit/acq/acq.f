+incdir+rtl/include
+incdir+dv/tb/model
rtl/ous_prefix_add.v
rtl/ous_tl_csa.v
rtl/ous_acq_trig.v
rtl/ous_acq_demod.v
rtl/ous_booth.v
rtl/ous_acq_joint.v
rtl/ous_acq_block.v
rtl/ous_acq_cordic.v
rtl/ous_acq_est.v
rtl/ous_acq.v
dv/sva/ous_acq_chk.sv
dv/tb/model/ous_model_pkg.sv
dv/unit/acq/tb_ous_acq.sv
