# Equivalence of mutant M030 (a deliberate test bug) with the acquisition decision.
# From the repository root, copy rtl/sync/ftd_sync_decide.v to build/M030/gold.v,
# put a second copy with the row's new text on the line that holds its old text
# in build/M030/gate.v, and run eqy -f dv/mutants/equiv/M030.eqy.
# The candidate list is read as a black box in both designs, because the
# mutant leaves it unchanged. Its inputs are still proved equal.

[gold]
read_verilog -Irtl/include -lib rtl/sync/ftd_sync_list.v
read_verilog -Irtl/include build/M030/gold.v
prep -top ftd_sync_decide

[gate]
read_verilog -Irtl/include -lib rtl/sync/ftd_sync_list.v
read_verilog -Irtl/include build/M030/gate.v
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
