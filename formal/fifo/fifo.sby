[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top fifo_formal ous_ram_1r1w.v ous_pck_fifo.v ous_pck.v fifo_formal.sv
prep -top fifo_formal

[files]
../../rtl/include/ous_defs.vh
../../rtl/include/ous_regs.vh
../../rtl/ous_ram_1r1w.v
../../rtl/ous_pck_fifo.v
../../rtl/ous_pck.v
fifo_formal.sv
