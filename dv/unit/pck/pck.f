-Irtl/include
-Idv/unit/pck
rtl/ous_ram_1r1w.v
rtl/ous_pck_fifo.v
rtl/ous_pck.v
dv/sva/ous_pck_chk.sv
dv/sva/ous_pck_fifo_chk.sv
dv/unit/pck/tb_ous_pck.sv
