+incdir+rtl/include
rtl/ous_itp.v
rtl/ous_prefix_add.v
rtl/ous_nco.v
rtl/ous_itp_seq.v
rtl/ous_itp_lane_dec.v
rtl/ous_itp_bank.v
rtl/ous_farrow.v
rtl/ous_itp_mu_table.v
dv/sva/ous_itp_chk.sv
dv/unit/itp/itp_ref_pkg.sv
dv/unit/itp/tb_ous_itp.sv
dv/unit/itp/tb_ous_itp_two.sv
