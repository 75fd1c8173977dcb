[gold]
read_slang -I gold/rtl gold/rtl/common/gctp_ram_sp.v gold/rtl/common/gctp_event_count.v gold/rtl/core/gctp_timing_orbit.v gold/rtl/core/gctp_bunch_group.v gold/dv/mutants/equivalence/gctp_bunch_group_context.sv --top gctp_bunch_group_context -G ITEMS=16 -G ORBIT=12
prep -top gctp_bunch_group_context
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/common/gctp_ram_sp.v gate/rtl/common/gctp_event_count.v gate/rtl/core/gctp_timing_orbit.v gate/rtl/core/gctp_bunch_group.v gate/dv/mutants/equivalence/gctp_bunch_group_context.sv --top gctp_bunch_group_context -G ITEMS=16 -G ORBIT=12
prep -top gctp_bunch_group_context
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[collect *]
join *

# The crossing predictions stay below ORBIT, so map addresses stay below 2 x ORBIT and the extra
# words of the larger map are never written or read. The crossing counters of the timing unit are
# brought into the partitions that read them. The map words and the mask rows are each proved as
# one partition, because proved one by one they spent most of the run starting the solver.
[partition *]
amend u_orbit.xing_reg,u_orbit.xing_next2_reg
merge u_bunch_group.u_map.g_flops.mem*
merge u_bunch_group.g_row*

# The map's read register goes to PDR at once, because the bit-level induction fails on it after
# about 10 s.
[strategy pdr_first]
use sby
engine abc pdr
timeout 600
apply gctp_bunch_group_context.u_bunch_group.u_map.g_flops.rdata_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
