-Irtl/include
rtl/ous_ram_1r1w.v
rtl/ous_det_fifo.v
rtl/ous_det_in.v
dv/sva/ous_det_in_chk.sv
dv/det/unit/in/tb_ous_det_in.sv
