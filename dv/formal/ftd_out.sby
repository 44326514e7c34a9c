[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_verilog -sv -formal ftd_fifo.v ftd_out.v ftd_out_drops.v
read_verilog -sv -formal ftd_out_formal.sv
prep -top ftd_out_formal

[files]
../../rtl/common/ftd_fifo.v
../../rtl/out/ftd_out.v
../../rtl/out/ftd_out_drops.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_plumb_defs.vh
ftd_out_formal.sv
