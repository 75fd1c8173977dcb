[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_mon_axi_tav.v --top gctp_mon_axi_tav -G ITEMS=16 -G ORBIT=12
prep -top gctp_mon_axi_tav
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_mon_axi_tav.v --top gctp_mon_axi_tav -G ITEMS=16 -G ORBIT=12
prep -top gctp_mon_axi_tav
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The read-ahead is idle after reset, and every address handshake loads the beat count with the
# burst, so the count is read only after it has taken a burst's value. It is left unmatched, and
# the active flag is brought into the partitions that read it.
[match *]
gold-nomatch ahead_left_reg
gate-nomatch ahead_left_reg

[collect *]
join *

[partition *]
amend ahead_active_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
