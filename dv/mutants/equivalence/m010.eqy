[gold]
read_slang -I gold/rtl gold/rtl/common/gctp_event_count.v gold/rtl/common/gctp_ram_sp.v gold/rtl/core/gctp_timing_orbit.v gold/rtl/core/gctp_aligner_port.v gold/rtl/core/gctp_aligner.v gold/dv/mutants/equivalence/gctp_aligner_context.sv --top gctp_aligner_context -G IN_PORTS=1 -G ORBIT=12
prep -top gctp_aligner_context
memory_map
opt_clean
# ports and flip-flops are the match points
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

[gate]
read_slang -I gate/rtl gate/rtl/common/gctp_event_count.v gate/rtl/common/gctp_ram_sp.v gate/rtl/core/gctp_timing_orbit.v gate/rtl/core/gctp_aligner_port.v gate/rtl/core/gctp_aligner.v gate/dv/mutants/equivalence/gctp_aligner_context.sv --top gctp_aligner_context -G IN_PORTS=1 -G ORBIT=12
prep -top gctp_aligner_context
memory_map
opt_clean
rename -hide w:* x:* %d t:*ff* %co:+[Q] w:* %i %d

# Errors are first counted in phase 1 of the crossing after the crossing lock. The phase lock starts
# at phase 1 and the crossing lock waits for a later phase 0, so the closing in phase 0, one cycle
# after phase 9, always writes the parity flag before that. The flag is left unmatched, and the
# phase and lock registers of the timing unit and the aligner's closing strobe are brought into the
# partitions that read it.
[match *]
gold-nomatch /u_aligner\.g_port\[0\]\.u_port\.parity_err_reg/
gate-nomatch /u_aligner\.g_port\[0\]\.u_port\.parity_err_reg/

[collect *]
join *

[partition *]
amend u_orbit.phase_reg,u_orbit.phase_locked_reg,u_orbit.xing_locked_reg,u_aligner.step_close_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 600
