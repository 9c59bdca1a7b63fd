-Irtl/include
rtl/ous_ram_1p.v
rtl/ous_det_prof.v
rtl/ous_det_regs.v
rtl/ous_det_ctl.v
dv/sva/ous_det_ctl_chk.sv
dv/det/unit/ctl/tb_ous_det_ctl.sv
