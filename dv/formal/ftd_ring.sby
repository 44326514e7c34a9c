[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ftd_ring_formal -I . ftd_ram_free.sv ftd_fifo.v ftd_ring.v ftd_ring_copy.v ftd_ctl_sched.v ftd_ring_formal.sv
prep -top ftd_ring_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
ftd_ram_free.sv
../../rtl/common/ftd_fifo.v
../../rtl/ring/ftd_ring.v
../../rtl/ring/ftd_ring_copy.v
../../rtl/ctl/ftd_ctl_sched.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_plumb_defs.vh
../../rtl/include/ftd_radix4_defs.vh
ftd_ring_formal.sv
