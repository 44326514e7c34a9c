# Mutant M050 against the candidate list

[gold]
read_verilog -Irtl/include gold.v
prep -top ftd_sync_list

[gate]
read_verilog -Irtl/include gate.v
prep -top ftd_sync_list

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
