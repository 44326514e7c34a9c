# Elaboration checks

yosys -import

set name $::env(ELAB_NAME)
set top $::env(ELAB_TOP)
set params {}
if {[info exists ::env(ELAB_PARAMS)]} {
  set params $::env(ELAB_PARAMS)
}

# Read and flatten the build
read_slang -D SYNTHESIS -I rtl/include {*}$params -f $::env(ELAB_FLIST) --top $top
hierarchy -check -top $top
yosys proc
flatten
opt_clean

# Count latches, loops and flops
proc selection_size {args} {
  set listed [string trim [tee -q -s result.string select -list {*}$args]]
  if {$listed eq ""} {
    return 0
  }
  return [llength [split $listed "\n"]]
}

set cells [selection_size t:*]
set latches [selection_size t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr]
set flops [selection_size t:\$dff t:\$adff t:\$dffe t:\$adffe t:\$sdff t:\$sdffe t:\$sdffce t:\$dffsr t:\$dffsre t:\$aldff t:\$aldffe]
scc -select
set loop_cells [selection_size %]
select -clear

# Undriven, multiply driven and looped nets
set check_log [tee -q -s result.string check]
if {![regexp {Found and reported ([0-9]+) problems} $check_log -> problems]} {
  error "elab $name: no result line from check"
}
set check_clean [expr {$problems == 0}]

set verdict PASS
if {$latches != 0 || $loop_cells != 0 || !$check_clean} {
  set verdict FAIL
}
puts [format "elab %s: top %s, %d cells, %d flop cells, %d latches, %d objects in loops, %d check problems: %s" \
  $name $top $cells $flops $latches $loop_cells $problems $verdict]

if {!$check_clean} {
  puts $check_log
}
if {$latches != 0} {
  puts [tee -q -s result.string select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr]
}
if {$verdict ne "PASS"} {
  error "elab $name failed"
}
