[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_regs_axil.v gold/rtl/core/gctp_regs_decode.v gold/rtl/core/gctp_regs_file.v gold/rtl/core/gctp_regs_timing.v gold/rtl/core/gctp_regs_periphery.v gold/rtl/core/gctp_regs_shadow.v gold/rtl/core/gctp_regs.v --top gctp_regs -G ITEMS=16 -G TERMS=8 -G PARTS=2 -G IN_PORTS=2 -G TW_PORTS=2
prep -top gctp_regs
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_regs_axil.v gate/rtl/core/gctp_regs_decode.v gate/rtl/core/gctp_regs_file.v gate/rtl/core/gctp_regs_timing.v gate/rtl/core/gctp_regs_periphery.v gate/rtl/core/gctp_regs_shadow.v gate/rtl/core/gctp_regs.v --top gctp_regs -G ITEMS=16 -G TERMS=8 -G PARTS=2 -G IN_PORTS=2 -G TW_PORTS=2
prep -top gctp_regs
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# Only indexed registers use the index, and their decode always sets it. The index is left
# unmatched, and the register number is brought into the partitions that read it.
[match *]
gold-nomatch u_decode.sel_index_reg
gate-nomatch u_decode.sel_index_reg

[collect *]
join *

# The two widest partitions go to reachability alone, because structural hashing folds the logic
# that both copies share and reachability finds the relation between the selected index and the
# register number. Every other partition tries induction first, and reachability where the
# selected index is read.
[partition *]
amend u_decode.sel_number_reg
name a_hist_sel u_shadow.hist_sel_reg
name a_read_data u_axil.r_data_reg

[strategy wide]
use sby
engine abc pdr
timeout 1200
apply gctp_regs.a_hist_sel
apply gctp_regs.a_read_data

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
