# Mutant M030 against the acquisition decision

# The candidate list is read as a black box in both designs, because the
# mutant leaves it unchanged. Its inputs are still proved equal.

[gold]
read_verilog -Irtl/include -lib rtl/sync/ftd_sync_list.v
read_verilog -Irtl/include gold.v
prep -top ftd_sync_decide

[gate]
read_verilog -Irtl/include -lib rtl/sync/ftd_sync_list.v
read_verilog -Irtl/include gate.v
prep -top ftd_sync_decide

# Leave the lane walk and the best value unmatched
# Bit 0 of lane_insert and of the values it selects differs while lane 0 is
# not in acquisition, and every reader masks it with lane_acq then. Both come
# from the same walk, so the walk and its readers must share a partition.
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

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
