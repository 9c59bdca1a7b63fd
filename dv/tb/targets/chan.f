+incdir+dv/tb
+incdir+dv/tb/targets
dv/tb/targets/ous_chan_dump.sv
