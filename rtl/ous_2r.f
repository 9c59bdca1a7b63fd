+incdir+rtl/include
rtl/ous_rst_sync.v
rtl/ous_prefix_add.v
rtl/ous_ram_1p.v
rtl/ous_ram_1r1w.v
rtl/ous_ctl_seq.v
rtl/ous_ctl_regs.v
rtl/ous_ctl_snap.v
rtl/ous_ctl.v
rtl/ous_fe_det.v
rtl/ous_fe.v
rtl/ous_fse_lane.v
rtl/ous_fse_lms.v
rtl/ous_fse.v
rtl/ous_lad.v
rtl/ous_acq_trig.v
rtl/ous_acq_demod.v
rtl/ous_booth.v
rtl/ous_acq_joint.v
rtl/ous_acq_block.v
rtl/ous_acq_cordic.v
rtl/ous_acq_est.v
rtl/ous_acq.v
rtl/ous_nco.v
rtl/ous_itp_lane_dec.v
rtl/ous_itp_mu_table.v
rtl/ous_farrow.v
rtl/ous_itp_bank.v
rtl/ous_itp_seq.v
rtl/ous_itp.v
rtl/ous_tl_csa.v
rtl/ous_tl_slicer.v
rtl/ous_tl_ted.v
rtl/ous_tl_filter.v
rtl/ous_tl_lms.v
rtl/ous_tl.v
rtl/ous_sm.v
rtl/ous_pck_fifo.v
rtl/ous_pck.v
rtl/ous_core.v
rtl/ous_jeq_mac.v
rtl/ous_jeq.v
rtl/ous_2r.v
