[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_timing_word.v --top gctp_timing_word -G PARTS=2 -G TW_PORTS=2
prep -top gctp_timing_word
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_timing_word.v --top gctp_timing_word -G PARTS=2 -G TW_PORTS=2
prep -top gctp_timing_word
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The BCR flags travel beside the event flags, and a word shows its BCR flag only for an event, so
# both sets of stage registers are compared as one sequential partition.
[match *]
gold-nomatch early_bcr_reg,late_bcr_reg,early_valid_reg,late_valid_reg
gate-nomatch early_bcr_reg,late_bcr_reg,early_valid_reg,late_valid_reg

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
