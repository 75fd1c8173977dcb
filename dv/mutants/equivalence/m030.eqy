[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_regs_axil.v gold/rtl/core/gctp_regs_file.v gold/rtl/core/gctp_regs_shadow.v gold/rtl/core/gctp_regs.v --top gctp_regs -G ITEMS=16 -G TERMS=8 -G PARTS=2 -G IN_PORTS=2 -G TW_PORTS=2
prep -top gctp_regs
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_regs_axil.v gate/rtl/core/gctp_regs_file.v gate/rtl/core/gctp_regs_shadow.v gate/rtl/core/gctp_regs.v --top gctp_regs -G ITEMS=16 -G TERMS=8 -G PARTS=2 -G IN_PORTS=2 -G TW_PORTS=2
prep -top gctp_regs
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# Only indexed registers use the index, and their decode always sets it. The index is left
# unmatched, and the register number is brought into the partitions that read it.
[match *]
gold-nomatch u_file.sel_index_reg
gate-nomatch u_file.sel_index_reg

[collect *]
join *

# The two longest partitions are named to sort first, so that they start first.
[partition *]
amend u_file.sel_number_reg
name a_hist_sel u_shadow.hist_sel_reg
name a_read_data u_axil.r_data_reg

# Partitions that read the selected index need its relation to the register number, which
# induction does not find, so reachability runs first.
[strategy pdr]
use sby
engine abc pdr
timeout 600

[strategy sat]
use sat
depth 5

# All 48 HIST_SEL channels form one partition, which takes several minutes.
[strategy pdr_long]
use sby
engine abc pdr
timeout 2400
pin gctp_regs.a_hist_sel
apply gctp_regs.a_hist_sel
