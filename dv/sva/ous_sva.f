dv/sva/ous_chk_settle.sv
dv/sva/ous_ctl_chk.sv
dv/sva/ous_fe_chk.sv
dv/sva/ous_fse_chk.sv
dv/sva/ous_itp_chk.sv
dv/sva/ous_jeq_chk.sv
dv/sva/ous_tl_chk.sv
dv/sva/ous_sm_chk.sv
dv/sva/ous_pck_chk.sv
dv/sva/ous_acq_chk.sv
dv/sva/ous_nco_coast_chk.sv
dv/sva/ous_ctl_stage_chk.sv
dv/sva/ous_pck_fifo_chk.sv
dv/sva/ous_ctl_cov.sv
dv/sva/ous_itp_cov.sv
dv/sva/ous_tl_cov.sv
dv/sva/ous_sm_cov.sv
dv/sva/ous_pck_cov.sv
dv/sva/ous_acq_cov.sv
dv/sva/ous_port_hold_chk.sv
