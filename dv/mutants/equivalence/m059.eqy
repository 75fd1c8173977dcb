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

# The read-ahead is idle after reset, and every address handshake loads the beat address with
# the burst's first, so the address is read only after it has taken a burst's value. It is left
# unmatched, and the active flag is brought into the partitions that read it.
[match *]
gold-nomatch ahead_word_reg
gate-nomatch ahead_word_reg

[collect *]
join *

# The entry count, tail and requests read the address through the allocation, and a partition of
# any one of them alone stays open, because the address is equal only while the read-ahead is
# active and that needs the other registers equal too. The control registers therefore form one
# partition, which closes in seconds. The entry data stays in partitions of its own. The flops start
# from unknown values, so the proof covers every run from reset.
[partition *]
amend ahead_active_reg
merge *_reg

# Signal correspondence first merges the flops that induction shows equal, and reachability with
# structural flop priorities proves the rest.
[strategy pdr]
use sby
engine abc scorr; pdr -y
timeout 600
