[gold]
read_slang -I gold/rtl --dir-prefix gold/ -f gold/rtl/common/sim/fakeram.f gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_matrix_table.v gold/rtl/core/gctp_matrix_term_lane.v gold/rtl/core/gctp_matrix_item_lane.v gold/rtl/core/gctp_matrix.v --top gctp_matrix -G ITEMS=16 -G TERMS=8
prep -top gctp_matrix
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl --dir-prefix gate/ -f gate/rtl/common/sim/fakeram.f gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_matrix_table.v gate/rtl/core/gctp_matrix_term_lane.v gate/rtl/core/gctp_matrix_item_lane.v gate/rtl/core/gctp_matrix.v --top gctp_matrix -G ITEMS=16 -G TERMS=8
prep -top gctp_matrix
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The first-of-block flag is loaded with the valid flag of the stage, so the two are compared as one
# sequential partition.
[match *]
gold-nomatch pick_first_reg,pick_valid_reg
gate-nomatch pick_first_reg,pick_valid_reg

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
