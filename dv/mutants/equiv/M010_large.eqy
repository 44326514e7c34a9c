# Mutant M010 against the scheduler, ENGINES 4

[gold]
read_verilog -Irtl/include gold.v
chparam -set ENGINES 4 ftd_ctl_sched
prep -top ftd_ctl_sched

[gate]
read_verilog -Irtl/include gate.v
chparam -set ENGINES 4 ftd_ctl_sched
prep -top ftd_ctl_sched

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
