[gold]
# The bank RAMs are black boxes on both sides, so the proof compares their pins and leaves out their
# words, which the mutant does not touch.
read_slang -I gold/rtl gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_bunch_tav_group.v gold/rtl/core/gctp_bunch_tav.v --blackboxed-module gctp_ram_sp --top gctp_bunch_tav -G ITEMS=16 -G ORBIT=12
prep -top gctp_bunch_tav
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_bunch_tav_group.v gate/rtl/core/gctp_bunch_tav.v --blackboxed-module gctp_ram_sp --top gctp_bunch_tav -G ITEMS=16 -G ORBIT=12
prep -top gctp_bunch_tav
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The add stage's address is read only when a word of the add stage is marked, and a word is
# marked only in the cycle after the read stage was valid, which loads the address. Its reset
# value is never used. It is left unmatched, and the stage flags are brought into the partitions
# that read it.
[match *]
gold-nomatch add_addr_reg
gate-nomatch add_addr_reg

[collect *]
join *

[partition *]
amend add_word_reg,read_valid_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
