[gold]
# The bin RAMs are black boxes on both sides, so the proof compares their pins and leaves out their
# words, which the mutant does not touch.
read_slang -I gold/rtl gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_histogram_channel.v gold/rtl/core/gctp_histogram.v --blackboxed-module gctp_ram_sp --top gctp_histogram -G ITEMS=16 -G PARTS=2 -G TW_PORTS=2 -G ORBIT=2
prep -top gctp_histogram
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_histogram_channel.v gate/rtl/core/gctp_histogram.v --blackboxed-module gctp_ram_sp --top gctp_histogram -G ITEMS=16 -G PARTS=2 -G TW_PORTS=2 -G ORBIT=2
prep -top gctp_histogram
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The channels read the first-slot flag only with the beat flag, which is low in the cycle after
# reset, so the reset value of the first-slot flag is never used. It is left unmatched, and the beat
# flag is brought into the partitions that read it.
[match gctp_histogram]
gold-nomatch tbp_first_reg
gate-nomatch tbp_first_reg

[collect *]
join *

# Each channel is proved as one partition, because its 27 registers proved one by one spent most
# of the run starting the solver.
[partition gctp_histogram]
amend tbp_beat_reg
merge /g_channel\[(\d+)\]\.u_channel\.busy_en_reg/ /g_channel\[\1\]\.u_channel\..*/

# The 1,536-bit read-modify-write path goes to a word-level solver, which proves it by induction of
# one step several times faster than the bit-level one.
[strategy word]
use sby
engine smtbmc bitwuzla
depth 1
apply gctp_histogram.old_reg
apply gctp_histogram.sum_reg
apply gctp_histogram.hist_rd_data

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
