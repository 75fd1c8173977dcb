[gold]
read_slang -I gold/rtl gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_counters_set.v gold/rtl/core/gctp_counters.v gold/dv/mutants/equivalence/gctp_counters_context.sv --top gctp_counters_context -G ITEMS=16 -G PARTS=2 -G IN_PORTS=1 -G TW_PORTS=2
prep -top gctp_counters_context
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_counters_set.v gate/rtl/core/gctp_counters.v gate/dv/mutants/equivalence/gctp_counters_context.sv --top gctp_counters_context -G ITEMS=16 -G PARTS=2 -G IN_PORTS=1 -G TW_PORTS=2
prep -top gctp_counters_context
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# The mutant loads the sum registers in every cycle, where the design loads them only in the add
# phases. A bank is written only in the cycle after an add phase, so the sums differ only where no
# write takes them. The add strobe and the sums are left unmatched, and the phase source, the
# schedule strobes and the flags that choose the swept sets are brought into the partitions that
# read them, so that induction sees the add before each write.
[match *]
gold-nomatch u_counters.rmw_add
gate-nomatch u_counters.rmw_add
gold-nomatch /u_counters\.u_set[01]\.g_bank\[[0-3]\]\.sum_reg/
gate-nomatch /u_counters\.u_set[01]\.g_bank\[[0-3]\]\.sum_reg/

[collect *]
join *

# The words of a bank form one partition, to save a solver start per word.
[partition *]
amend phase_reg,phase_locked_reg
amend u_counters.running_reg,u_counters.drain_reg,u_counters.res_parity_reg
amend u_counters.sweep_read,u_counters.sweep_write,u_counters.rmw_capture,u_counters.add_row
amend u_counters.sweep_row,u_counters.snap_phase,u_counters.read_phase
merge /(u_counters\.u_set[01]\.g_bank\[[0-3]\]\.u_ram\.g_flops)\.mem\[0\]/ /\1\.mem\[\d+\]/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
