[tasks]
order
frame
frame_prove
size
drain
reach

[options]
order: mode prove
frame: mode bmc
frame: depth 16
frame_prove: mode prove
size: mode bmc
size: depth 14
drain: mode bmc
drain: depth 16
reach: mode cover
reach: depth 16

[engines]
order: abc pdr
frame: abc bmc3
frame_prove: abc pdr
size: abc bmc3
drain: abc bmc3
reach: smtbmc yices

[script]
order: read_slang -DPCK_ORDER --top pck_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v pck_formal.sv
frame: read_slang -DPCK_FRAME --top pck_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v pck_formal.sv
frame_prove: read_slang -DPCK_FRAME --top pck_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v pck_formal.sv
size: read_slang -DPCK_SIZE --top pck_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v pck_formal.sv
drain: read_slang -DPCK_DRAIN --top pck_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v pck_formal.sv
reach: read_slang -DPCK_COVER --top pck_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v pck_formal.sv
prep -top pck_formal

[files]
../../rtl/include/ous_defs.vh
../../rtl/include/ous_regs.vh
../../rtl/ous_ram_1r1w.v
../../rtl/ous_pck_fifo.v
../../rtl/ous_pck.v
pck_formal.sv
