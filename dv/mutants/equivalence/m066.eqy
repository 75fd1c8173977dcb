[gold]
# The bank RAMs are black boxes on both sides, so the proof compares their pins and leaves out their
# words, which the mutant does not touch. The macro models are read only to elaborate the wrapper.
read_slang -I gold/rtl --dir-prefix gold/ -f gold/rtl/common/sim/fakeram.f gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_bunch_tav_group.v gold/rtl/core/gctp_bunch_tav.v --blackboxed-module gctp_ram_sp --top gctp_bunch_tav -G ITEMS=32 -G ORBIT=12
prep -top gctp_bunch_tav
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ -f gate/rtl/common/sim/fakeram.f gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_bunch_tav_group.v gate/rtl/core/gctp_bunch_tav.v --blackboxed-module gctp_ram_sp --top gctp_bunch_tav -G ITEMS=32 -G ORBIT=12
prep -top gctp_bunch_tav
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# A word holds W = min(4, ITEMS/8) bins and ITEMS/8 is a power of two, so W is 2 or 4 and the
# compares with 2 and 3 select the same half-word branch. At 32 items W is 4 and the half-word
# select is built.
[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
