[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ftd_siso_acs_radix4_formal -G FIRST_SET=2 -G LAST_SET=2 -G PROOF=1 -I . ftd_siso_acs.v ftd_siso_acs_radix4.v ftd_siso_acs_radix4_formal.sv
prep -top ftd_siso_acs_radix4_formal
# Fail unless the design is purely combinational
select -assert-none t:$ff t:$dff t:$dffe t:$adff t:$adffe t:$aldff t:$aldffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$mem t:$mem_v2 t:$anyinit
# Let out-of-range bit selects take any value
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/siso/ftd_siso_acs.v
../../rtl/siso/ftd_siso_acs_radix4.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_siso_defs.vh
ftd_siso_acs_radix4_formal.sv
