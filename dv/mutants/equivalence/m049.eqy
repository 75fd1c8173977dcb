[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_hot_items_lane.v gold/rtl/core/gctp_hot_items.v gold/dv/mutants/equivalence/gctp_hot_items_context.sv --top gctp_hot_items_context -G ITEMS=16 -G ORBIT=12
prep -top gctp_hot_items_context
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_hot_items_lane.v gate/rtl/core/gctp_hot_items.v gate/dv/mutants/equivalence/gctp_hot_items_context.sv --top gctp_hot_items_context -G ITEMS=16 -G ORBIT=12
prep -top gctp_hot_items_context
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The decision flag is low in the cycle after reset, so the unit's copy of it is read only after
# it has taken the flag's value. The copy is left unmatched, and the decision flag is brought into
# the partitions that read it.
[match *]
gold-nomatch u_hot_items.decided_reg
gate-nomatch u_hot_items.decided_reg

[collect *]
join *

# The lanes are proved as one partition, because their registers proved one by one spent most of
# the run starting the solver.
[partition *]
amend decided_reg
merge u_hot_items.g_lane*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
