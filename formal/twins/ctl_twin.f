// Random-pin bench of ous_ctl with the zone-bank and staging checker
+incdir+rtl/include
rtl/ous_ram_1p.v
rtl/ous_ctl_regs.v
rtl/ous_ctl_snap.v
rtl/ous_ctl_seq.v
rtl/ous_ctl.v
dv/sva/ous_ctl_stage_chk.sv
formal/twins/ous_ctl_twin_tb.sv
