# ACS loop synthesis on ASAP7

yosys -import

set top $::env(ACS_TOP)
set logmap $::env(ACS_LOGMAP)
set out_dir $::env(ACS_OUT)
set lib_dir $::env(ACS_LIB_DIR)

# Read the core sources
read_verilog -DSYNTHESIS -I rtl/include {*}[glob rtl/siso/*.v] rtl/common/ftd_ram_1r1w.v
hierarchy -check -top $top -chparam LOGMAP $logmap

# Map to the slow-corner RVT cells
# The flop library stays out of abc, which fails when it is given one, and
# abc runs without a constraint file, whose sizing step crashes on this design.
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set lib_args [list -liberty $seq_lib]
set comb_args {}
foreach group {SIMPLE INVBUF AO OA} {
  set lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_*.lib]
  lappend lib_args -liberty $lib
  lappend comb_args -liberty $lib
}
# abc crashes when the weak xp cells are excluded as well, so they stay
# allowed here. They are slower than the cells the platform keeps, which makes
# the figure pessimistic.
set dont_use {-dont_use *x1p*_ASAP7*}
set dont_use_seq {-dont_use SDF* -dont_use ICG*}

synth -top $top -flatten
opt -purge
dfflibmap -liberty $seq_lib {*}$dont_use {*}$dont_use_seq
opt
abc -D 3000 {*}$comb_args {*}$dont_use
setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge

tee -o $out_dir/cells.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
