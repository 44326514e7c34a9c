# Equivalence of mutant M010 (a deliberate test bug) with the scheduler.
# From the repository root, copy rtl/ctl/ftd_ctl_sched.v to build/M010/gold.v,
# put a second copy with the row's new text on line 82 in build/M010/gate.v,
# and run eqy -f dv/mutants/equiv/M010.eqy. Set ENGINES to 1 for the small
# build.

[gold]
read_verilog -Irtl/include build/M010/gold.v
chparam -set ENGINES 4 ftd_ctl_sched
prep -top ftd_ctl_sched

[gate]
read_verilog -Irtl/include build/M010/gate.v
chparam -set ENGINES 4 ftd_ctl_sched
prep -top ftd_ctl_sched

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
