[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_hot_items_lane.v gold/rtl/core/gctp_hot_items.v --top gctp_hot_items -G ITEMS=16 -G ORBIT=12
prep -top gctp_hot_items
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_hot_items_lane.v gate/rtl/core/gctp_hot_items.v --top gctp_hot_items -G ITEMS=16 -G ORBIT=12
prep -top gctp_hot_items
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# Reset also clears the clear bits, so a clear applied in the cycle after reset clears nothing. The
# apply flag is left unmatched, and the clear bits are brought into the partitions that read it.
[match *]
gold-nomatch clear_apply_reg
gate-nomatch clear_apply_reg

[collect *]
join *

# The lanes are proved as one partition, because their registers proved one by one spent most of
# the run starting the solver.
[partition *]
amend clear_bits_reg
merge g_lane*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
