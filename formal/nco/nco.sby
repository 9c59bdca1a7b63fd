[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top nco_formal -I. ous_prefix_add.v ous_nco.v nco_formal.sv
prep -top nco_formal
setundef -undriven -anyseq

[files]
../../rtl/include/ous_defs.vh
../../rtl/include/ous_regs.vh
../../rtl/ous_prefix_add.v
../../rtl/ous_nco.v
nco_formal.sv
