[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_veto_bucket.v gold/rtl/core/gctp_veto_partition.v --top gctp_veto_partition -G BUSY_INPUTS=2
prep -top gctp_veto_partition
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_veto_bucket.v gate/rtl/core/gctp_veto_partition.v --top gctp_veto_partition -G BUSY_INPUTS=2
prep -top gctp_veto_partition
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
