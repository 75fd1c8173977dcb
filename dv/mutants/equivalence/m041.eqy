[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_readout_reader.v --top gctp_readout_reader
prep -top gctp_readout_reader
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_readout_reader.v --top gctp_readout_reader
prep -top gctp_readout_reader
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The last-row flag takes its default only for a read pointer of 3, where the beat count also keeps
# its default of zero. The last lane is then never reached, so the flag is masked in both designs.
[collect *]
join *

[strategy sat]
use sat
depth 5
