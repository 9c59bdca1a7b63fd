[tasks]
bank
stage

[options]
mode prove
bank: depth 4
stage: depth 4
timeout 600

[engines]
bank: abc pdr
stage: smtbmc yices

[script]
bank: read_slang -DCTL_BANK --top ctl_formal zone_ram_free.v ous_ctl_regs.v ous_ctl_snap.v ous_ctl_seq.v ous_ctl.v ctl_formal.sv
stage: read_slang -DCTL_STAGE --top ctl_formal zone_ram_free.v ous_ctl_regs.v ous_ctl_snap.v ous_ctl_seq.v ous_ctl.v ctl_formal.sv
prep -top ctl_formal
setundef -undriven -anyseq
# Bits of a part-select outside its vector are x, and the AIGER writer
# takes no x, so they become free values too
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq

[files]
../../rtl/include/ous_defs.vh
../../rtl/include/ous_regs.vh
../../rtl/ous_ctl_regs.v
../../rtl/ous_ctl_snap.v
../../rtl/ous_ctl_seq.v
../../rtl/ous_ctl.v
zone_ram_free.v
ctl_formal.sv
