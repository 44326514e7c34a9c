[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal ftd_ctl_sched.v ftd_ctl_seq.v
read_verilog -sv -formal ftd_ctl_formal.sv
chparam -set RADIX 4 ftd_ctl_formal
prep -top ftd_ctl_formal

[files]
../../rtl/ctl/ftd_ctl_sched.v
../../rtl/ctl/ftd_ctl_seq.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_plumb_defs.vh
../../rtl/include/ftd_eng_defs.vh
ftd_ctl_formal.sv
