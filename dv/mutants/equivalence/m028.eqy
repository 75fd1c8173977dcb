[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_veto_bucket.v gold/rtl/core/gctp_veto_partition.v gold/rtl/core/gctp_veto_table.v gold/rtl/core/gctp_veto.v --top gctp_veto -G ITEMS=16 -G PARTS=2 -G BUSY_INPUTS=2
prep -top gctp_veto
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_veto_bucket.v gate/rtl/core/gctp_veto_partition.v gate/rtl/core/gctp_veto_table.v gate/rtl/core/gctp_veto.v --top gctp_veto -G ITEMS=16 -G PARTS=2 -G BUSY_INPUTS=2
prep -top gctp_veto
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The slot of a TAP beat is loaded whenever the beat is valid, so its reset value is never used. It
# is left unmatched, and the valid flag is brought into the partitions that read it.
[match *]
gold-nomatch beat_slot_reg
gate-nomatch beat_slot_reg

[collect *]
join *

[partition *]
amend beat_valid_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
