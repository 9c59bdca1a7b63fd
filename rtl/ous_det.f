+incdir+rtl/include
rtl/ous_rst_sync.v
rtl/ous_ram_1p.v
rtl/ous_ram_1r1w.v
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
