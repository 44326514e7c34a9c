# ASAP7 synthesis

yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set sources [list -I rtl/include {*}$::env(SYNTH_SOURCES)]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner RVT cells as the flow lists them, and every fake macro
set cell_libs {}
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$name
}
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# List the storage arrays as read and as mapped
# The first read gives the logical arrays of the behavioral RAM models. The
# second gives the arrays left in flops once the wrappers tile the rest with
# macros. Both keep the hierarchy, so that each array is found by its module.
proc list_memories {view defines lib_files list_file} {
  if {[llength $lib_files] > 0} {
    read_liberty -lib {*}$lib_files
  }
  read_slang -D SYNTHESIS {*}$defines --keep-hierarchy {*}$::sources --top $::top
  hierarchy -check -top $::top
  yosys proc
  memory_collect
  foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
    if {$path eq ""} {
      continue
    }
    set split_at [string first "/" $path]
    set module [string range $path 0 [expr {$split_at - 1}]]
    set memory [string range $path [expr {$split_at + 1}] end]
    set words [rtlil::get_param -uint $module $memory SIZE]
    set width [rtlil::get_param -uint $module $memory WIDTH]
    puts $list_file "$view\t$module\t$memory\t$words\t$width"
  }
  design -reset
}

if {$::env(SYNTH_MEMORY_LIST) ne ""} {
  set list_file [open $::env(SYNTH_MEMORY_LIST) w]
  list_memories logical {} {} $list_file
  list_memories mapped {-D FTD_ASAP7_MACROS} $macro_libs $list_file
  close $list_file
}

# Read the design with large arrays on macros
read_liberty -overwrite -setattr liberty_cell -lib {*}$cell_libs {*}$macro_libs
set keep {}
if {$::env(SYNTH_FLATTEN) eq "0"} {
  set keep --keep-hierarchy
}
read_slang -D SYNTHESIS -D FTD_ASAP7_MACROS --compat=vcs --ignore-assertions {*}$keep {*}$sources --top $top
hierarchy -check -top $top

# Stop at the elaborated hierarchy when only its macros are wanted
if {[info exists ::env(SYNTH_ELABORATE_ONLY)] && $::env(SYNTH_ELABORATE_ONLY) eq "1"} {
  tee -q -o $out/cells.json stat -json -top $top
  return
}

# Map to cells
if {$::env(SYNTH_FLATTEN) eq "0"} {
  synth -top $top
} else {
  synth -top $top -flatten
}
opt -purge
dfflibmap -liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib {*}$dont_use
opt
abc -D 3000 {*}$lib_args {*}$dont_use
setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge

# Report and write the netlist
tee -q -o $out/cells.txt stat {*}$lib_args -top $top
tee -q -o $out/cells.json stat -json {*}$lib_args -top $top
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
