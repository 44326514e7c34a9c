# Mutant M030 against the acquisition decision

# The candidate list is flattened into the decision, so that no port of the
# list cuts the lane walk off from the readers that mask the faulty bit.

[gold]
read_verilog -Irtl/include rtl/sync/ftd_sync_list.v
read_verilog -Irtl/include gold.v
prep -flatten -top ftd_sync_decide

[gate]
read_verilog -Irtl/include rtl/sync/ftd_sync_list.v
read_verilog -Irtl/include gate.v
prep -flatten -top ftd_sync_decide

# Leave the lane walk, the best value and the list inputs unmatched
# Bit 0 of lane_insert and of the values it selects differs while lane 0 is
# not in acquisition, and every reader masks it with lane_acq or lane_last
# then. Both come from the same walk, so the walk and its readers must share
# a partition.
[match ftd_sync_decide]
gold-nomatch lane_*
gold-nomatch *_walk
gold-nomatch value_*
gold-nomatch final_value
gold-nomatch base_valid_*
gold-nomatch take_best_*
gold-nomatch after_*
gold-nomatch lock_*
gold-nomatch fail_*
gold-nomatch u_list.ftd_sync_list_*

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
