[tasks]
p1_tap: chk_p1_tap cut_matrix cut_prescale pdr default
p1_tav: chk_p1_tav_tap cut_matrix cut_prescale cut_sources cut_tav_mask pdr default
p2_rules: chk_p2_rules cut_tap cut_buckets pdr default
p2_stages: chk_p2_stages cut_tap cut_limits kind default
p2_limits: chk_p2_limits cut_tap cut_limits kind default
p2_word: chk_p2_word cut_matrix cut_tbp cut_tap step default
p2_search: chk_p2_search cut_tap search
p3_busy: chk_p3 cut_tap pdr default
p4_when: chk_p4_when cut_matrix cut_tbp cut_tap pdr default
p4_copy: chk_p4_copy cut_matrix cut_tbp cut_tap pdr default
p4_map: chk_p4_map cut_matrix cut_tbp cut_tap scorr_pdr default
p5_tw_frame: chk_p5_frame cut_tap pdr default
p5_tw_word: chk_p5_word cut_results scorr_pdr default
p5_sources: chk_p5_sources keep_align cut_matrix cut_tap pdr default
p1_l1a_tav: chk_p1_l1a_tav cut_matrix cut_tap cut_prescale cut_sources scorr_bounded default

# The default tasks but p1_l1a_tav are unbounded proofs from reset, so they hold for every
# crossing, block and host write the environment makes. Most run property-directed reachability.
# p4_map and p5_tw_word first merge the signals that signal correspondence proves equal, which
# made them faster here and the other reachability tasks slower or no faster. The configuration
# checks run as two tasks, p4_when for the timing of bank flips and copy loads and p4_copy for the
# contents of the copies and shadows, which together took less than half the time of one task.
# The dead-time and bucket tasks run k-induction on invariants that tie the veto unit's state to
# the checker's L1A history: p2_stages proves the unit's stage registers, and p2_limits the rest,
# taking the stage invariants, the environment checks and the event flag and L1A rules of p2_rules
# as assumptions. p2_word takes the proven dead-time, bucket and timing-word assertions as
# assumptions, and the checker's invariant that the results a picked event takes already keep the
# rules closes it by k-induction of two cycles, two because the assertions are clocked. A
# counterexample names its assertion and frame without a replayed trace. p1_l1a_tav is a bounded
# proof at 20 crossings, and p2_search a bounded search for the deliberate test bugs only. The
# bounded proof takes free TAP bits, which the veto unit and the checker both read, and first merges
# equal signals, which together made it about a third faster here.
[options]
pdr: mode prove
scorr_pdr: mode prove
kind: mode prove
scorr_bounded: mode bmc
scorr_bounded: depth 200
search: mode bmc
search: depth 200
kind: depth 3
step: mode prove
step: depth 2
aigsmt none

[engines]
pdr: abc pdr
scorr_pdr: abc scorr; pdr
kind: smtbmc bitwuzla
step: smtbmc yices
scorr_bounded: abc scorr; bmc3
search: abc bmc3

[script]
# The checker follows one free item, one free event and one free bit of the trigger type and data.
# It reads dead-times and buckets from the veto unit's active copy and the port map from the timing
# unit's active copy, both of which the configuration tasks prove.
# The readout, counter, histogram, per-bunch TAV and monitor units are black boxes whose outputs are
# free, which only adds behaviour. The trigger path sees them only through readout busy and the counter drain.
read_slang -D GCTP_CORE_CHK_SYMBOLIC -D GCTP_CORE_CHK_BUCKETS=4 -D GCTP_CORE_CHK_DELAYS=4 -I rtl -f rtl/central.f -f rtl/common/sim/fakeram.f gctp_core_chk.sv gctp_core_formal.sv --blackboxed-module gctp_readout --blackboxed-module gctp_counters --blackboxed-module gctp_histogram --blackboxed-module gctp_monitor --blackboxed-module gctp_mon_axi --blackboxed-module gctp_bunch_tav --top gctp_core_formal
hierarchy -top gctp_core_formal
cutpoint -blackbox
# Every task keeps the environment checks and its own assertions. The aligner latency is not proven
# here, because its proof did not finish within the limit, and L1A implies TAV only to a bounded
# depth. Simulation checks both. The checker keeps the four newest L1As of a partition here, and
# the harness follows one picked L1A of any rank, which covers every bucket limit.
chk_p1_tap: delete */t:$check */*a_p1_* */*a_p1_l1a_has_tav */*a_p1_tav_implies_* %u %d %d */*a_env_* %d
chk_p1_tav_tap: delete */t:$check */*a_p1_tav_implies_* %d */*a_env_* %d
chk_p2_rules: delete */t:$check */*a_p2_* */*a_p2_bucket */*a_p2_bucket_picked */*a_p2_deadtime */*a_p2_word_rules %u %u %u %d %d */*a_env_* %d */*a_inv_valid %d */*a_inv_lock %d
chk_p2_stages: delete */t:$check */*a_inv_count */*a_inv_oldest */*a_inv_expire */*a_inv_select */*a_inv_full */*a_inv_sources %u %u %u %u %u %d */*a_env_* %d
chk_p2_stages: chformal -assert2assume */*a_env_*
chk_p2_limits: delete */t:$check */*a_p2_deadtime */*a_p2_bucket */*a_p2_bucket_picked */*a_p2_l1a_only_for_events */*a_inv_* %u %u %u %u */*a_inv_word_* %d %d */*a_env_* %d
chk_p2_limits: chformal -assert2assume */*a_env_* */*a_inv_valid */*a_inv_lock */*a_p2_l1a_only_for_events
chk_p2_limits: chformal -assert2assume */*a_inv_count */*a_inv_oldest */*a_inv_expire */*a_inv_select */*a_inv_full */*a_inv_sources
chk_p2_word: delete */t:$check */*a_p2_word_rules */*a_inv_word_* */*a_p2_deadtime */*a_p2_bucket */*a_p5_tw_event %u %u %u %u %d */*a_env_* %d
chk_p2_word: chformal -assert2assume */*a_env_* */*a_p2_deadtime */*a_p2_bucket */*a_p5_tw_event
chk_p2_search: delete */t:$check */*a_p2_deadtime */*a_p2_bucket */*a_p2_word_rules %u %u %d */*a_env_* %d
chk_p3: delete */t:$check */*a_p3_* %d */*a_env_* %d
chk_p4_when: delete */t:$check */*a_p4_* */*a_p4_map_* */*a_p4_shadow_held */*a_p4_*_copy_* %u %u %d %d */*a_env_* %d
chk_p4_copy: delete */t:$check */*a_p4_shadow_held */*a_p4_*_copy_* %u %d */*a_env_* %d
chk_p4_map: delete */t:$check */*a_p4_map_* %d */*a_env_* %d
chk_p5_frame: delete */t:$check */*a_p5_tw_* */*a_p5_tw_event */*a_p5_tw_ttype %u %d %d */*a_env_* %d
chk_p5_word: delete */t:$check */*a_p5_tw_event */*a_p5_tw_ttype %u %d */*a_env_* %d
chk_p1_l1a_tav: delete */t:$check */*a_p1_l1a_has_tav %d */*a_env_* %d
chk_p5_sources: delete */t:$check */*a_p5_sources_* %d */*a_env_* %d
# Cut points free the data of stages a task does not look at, which only adds behaviour. Readout
# busy and the counter drain feed back into the trigger path and block sequencer, so they are
# always free. The results keep their registers, which hold them through their crossing.
cutpoint */u_core.readout_busy */u_core.cnt_draining
cut_matrix: cutpoint */u_core.item_bits
cut_tbp: cutpoint */u_core.tbp_bits
cut_tap: cutpoint */u_core.tap_bits
cut_results: cutpoint */u_core.u_veto.g_part*.u_partition.veto */u_core.u_veto.done_tap_reg */u_core.u_veto.done_ttype_reg
cut_buckets: cutpoint */u_core.u_veto.g_part*.u_partition.g_bucket*.u_bucket.full
cut_limits: cutpoint */u_core.cfg_deadtime */u_core.cfg_bucket_limit */u_core.cfg_bucket_window */u_core.cfg_bucket_mask
cut_sources: cutpoint */u_core.u_veto.g_part*.u_partition.early_source_reg
# The item output table only masks the stored TAP bits that form TAV, so TAV implies TAP for any
# enable and partition read there.
cut_tav_mask: cutpoint */u_core.u_veto.tav_enable */u_core.u_veto.tav_partition
cut_prescale: cutpoint */u_core.u_prescaler.g_lane*.u_lane.accept
~keep_align: cutpoint */u_core.align_bits
# Checks and cut points go first, so the optimization works on the smaller design.
prep -top gctp_core_formal
# Out-of-range selects read as free values. The checker's history arrays become flops, which
# induction handles far better than arrays.
techmap */t:$shiftx
setundef -anyseq
memory_map
opt_clean

[files]
rtl
dv/checkers/gctp_core_chk.sv
formal/core/gctp_core_formal.sv
formal/common/gctp_core_env.svh
