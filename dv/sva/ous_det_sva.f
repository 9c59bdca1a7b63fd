dv/sva/ous_det_in_chk.sv
dv/sva/ous_det_out_chk.sv
dv/sva/ous_det_eng_chk.sv
dv/sva/ous_det_ctl_chk.sv
dv/sva/ous_det_top_chk.sv
