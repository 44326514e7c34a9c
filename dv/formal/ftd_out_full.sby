[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ftd_out_full_formal -I . ftd_fifo.v ftd_out.v ftd_out_drops.v ftd_out_full_formal.sv
prep -top ftd_out_full_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/common/ftd_fifo.v
../../rtl/out/ftd_out.v
../../rtl/out/ftd_out_drops.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_plumb_defs.vh
ftd_out_full_formal.sv
