[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ftd_pi_xbank_formal -I . ftd_ram_watch.sv ftd_pi_xqueue.v ftd_pi_xbank.v ftd_pi_xbank_formal.sv
hierarchy -top ftd_pi_xbank_formal
prep -top ftd_pi_xbank_formal
memory_map
opt_clean
setundef -undriven -anyseq

[files]
ftd_ram_watch.sv
../../rtl/pi/ftd_pi_xqueue.v
../../rtl/pi/ftd_pi_xbank.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_eng_defs.vh
../../rtl/include/ftd_radix4_defs.vh
ftd_pi_xbank_formal.sv
