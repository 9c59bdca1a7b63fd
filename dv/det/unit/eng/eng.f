-Irtl/include
rtl/ous_ram_1r1w.v
rtl/ous_det_sbuf.v
rtl/ous_det_bmu.v
rtl/ous_det_acs.v
rtl/ous_det_lifo.v
rtl/ous_det_llr.v
rtl/ous_det_obuf.v
rtl/ous_det_eng_seq.v
rtl/ous_det_eng.v
dv/sva/ous_det_eng_chk.sv
dv/det/unit/eng/eng_ref_pkg.sv
dv/det/unit/eng/eng_sched_pkg.sv
dv/det/unit/eng/tb_ous_det_eng.sv
