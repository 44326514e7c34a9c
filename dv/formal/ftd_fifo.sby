[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal ftd_fifo.v
read_verilog -sv -formal ftd_fifo_formal.sv
prep -top ftd_fifo_formal_top

[files]
../../rtl/common/ftd_fifo.v
ftd_fifo_formal.sv
