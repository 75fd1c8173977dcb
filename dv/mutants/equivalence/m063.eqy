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

# The mutant also captures zero in cycles where the read stage is idle and its last beat was a
# first visit. The sum takes the captured word only in the cycle after a valid read stage, whose
# capture both sides share: a first visit captures in every word, and a later visit captures
# each word that it adds. The captured words are left unmatched, and the read and add stages are
# brought into the partitions that read them.
[match *]
gold-nomatch /g_group\[\d+\]\.u_group\.old_reg/
gate-nomatch /g_group\[\d+\]\.u_group\.old_reg/

[collect *]
join *

[partition *]
amend read_valid_reg,read_visited_reg,read_word_reg,read_bits_reg,add_word_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
