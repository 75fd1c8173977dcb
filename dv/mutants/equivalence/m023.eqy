[gold]
# The term table macro is a black box on both sides, as in synthesis, so the proof compares its
# pins and leaves out its 512 words, which took most of the run.
read_slang -I gold/rtl --dir-prefix gold/ -f gold/rtl/common/sim/fakeram.f gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_matrix_table.v gold/rtl/core/gctp_matrix_term_lane.v gold/rtl/core/gctp_matrix_item_lane.v gold/rtl/core/gctp_matrix.v --blackboxed-module fakeram_512x8 --top gctp_matrix -G ITEMS=16 -G TERMS=8
prep -top gctp_matrix
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ -f gate/rtl/common/sim/fakeram.f gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_matrix_table.v gate/rtl/core/gctp_matrix_term_lane.v gate/rtl/core/gctp_matrix_item_lane.v gate/rtl/core/gctp_matrix.v --blackboxed-module fakeram_512x8 --top gctp_matrix -G ITEMS=16 -G TERMS=8
prep -top gctp_matrix
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The first-of-block flag is loaded whenever the stage is valid, so its reset value is never used.
# It is left unmatched, and the valid flag is brought into the partitions that read it.
[match *]
gold-nomatch pick_first_reg
gate-nomatch pick_first_reg

[collect *]
join *

[partition *]
amend pick_valid_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
