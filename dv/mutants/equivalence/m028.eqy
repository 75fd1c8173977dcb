[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_veto_bucket.v gold/rtl/core/gctp_veto_partition.v gold/rtl/core/gctp_veto_table.v gold/rtl/core/gctp_veto.v --top gctp_veto -G ITEMS=16 -G PARTS=2 -G BUSY_INPUTS=2
prep -top gctp_veto
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_veto_bucket.v gate/rtl/core/gctp_veto_partition.v gate/rtl/core/gctp_veto_table.v gate/rtl/core/gctp_veto.v --top gctp_veto -G ITEMS=16 -G PARTS=2 -G BUSY_INPUTS=2
prep -top gctp_veto
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The slot of a TAP beat is loaded with its valid flag, so the two are compared as one sequential
# partition.
[match *]
gold-nomatch beat_slot_reg,beat_valid_reg
gate-nomatch beat_slot_reg,beat_valid_reg

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
