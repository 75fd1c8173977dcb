[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_timing_word.v --top gctp_timing_word -G PARTS=2 -G TW_PORTS=2
prep -top gctp_timing_word
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_timing_word.v --top gctp_timing_word -G PARTS=2 -G TW_PORTS=2
prep -top gctp_timing_word
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# A BCR flag travels beside its event flag, and a word shows it only for an event. The BCR flags are
# left unmatched, and the event flags are brought into the partitions that read them.
[match *]
gold-nomatch early_bcr_reg,late_bcr_reg
gate-nomatch early_bcr_reg,late_bcr_reg

[collect *]
join *

[partition *]
amend early_valid_reg,late_valid_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
