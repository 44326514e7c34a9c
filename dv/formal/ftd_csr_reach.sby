[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang --top ftd_csr_formal -I . ftd_csr.v ftd_csr_apply.v ftd_csr_code.v ftd_csr_labels.v ftd_csr_profile.v ftd_csr_read.v ftd_csr_slots.v ftd_csr_stats.v ftd_csr_table.v ftd_csr_write.v ftd_csr_formal.sv
prep -top ftd_csr_formal
setundef -anyseq

[files]
../../rtl/csr/ftd_csr.v
../../rtl/csr/ftd_csr_apply.v
../../rtl/csr/ftd_csr_code.v
../../rtl/csr/ftd_csr_labels.v
../../rtl/csr/ftd_csr_profile.v
../../rtl/csr/ftd_csr_read.v
../../rtl/csr/ftd_csr_slots.v
../../rtl/csr/ftd_csr_stats.v
../../rtl/csr/ftd_csr_table.v
../../rtl/csr/ftd_csr_write.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_eng_defs.vh
../../rtl/include/ftd_front_defs.vh
../../rtl/include/ftd_plumb_defs.vh
../../rtl/include/ftd_regs.vh
ftd_csr_formal.sv
