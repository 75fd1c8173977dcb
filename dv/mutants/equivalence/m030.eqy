[gold]
read_slang -I gold/rtl gold/rtl/core/gctp_regs_axil.v gold/rtl/core/gctp_regs_file.v gold/rtl/core/gctp_regs_shadow.v gold/rtl/core/gctp_regs.v --top gctp_regs -G ITEMS=16 -G TERMS=8 -G PARTS=2 -G IN_PORTS=2 -G TW_PORTS=2
prep -top gctp_regs
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/core/gctp_regs_axil.v gate/rtl/core/gctp_regs_file.v gate/rtl/core/gctp_regs_shadow.v gate/rtl/core/gctp_regs.v --top gctp_regs -G ITEMS=16 -G TERMS=8 -G PARTS=2 -G IN_PORTS=2 -G TW_PORTS=2
prep -top gctp_regs
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# Only indexed registers read the index, and their decode always sets it, so the selected index is
# compared together with the selected register number.
[match *]
gold-nomatch u_file.sel_index_reg,u_file.sel_number_reg
gate-nomatch u_file.sel_index_reg,u_file.sel_number_reg

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
