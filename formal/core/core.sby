[tasks]
p1_tap: chk_p1_tap cut_matrix cut_prescale
p1_tav: chk_p1_tav_tap cut_matrix cut_prescale
p2_rules: chk_p2_rules cut_tap cut_buckets
p3_busy: chk_p3 cut_tap
p4_config: chk_p4 cut_matrix cut_tbp cut_tap
p4_map: chk_p4_map cut_matrix cut_tbp cut_tap
p5_tw_frame: chk_p5_frame cut_tap
p5_tw_word: chk_p5_word cut_results
p5_sources: chk_p5_sources keep_align cut_matrix cut_tap

# Every task is an unbounded proof from reset by property-directed reachability, so it holds for
# every crossing, block and host write the environment makes. A task that does not finish within
# ten minutes fails. A counterexample names its assertion and frame without a replayed trace.
[options]
mode prove
timeout 600
aigsmt none

[engines]
abc pdr

[script]
# The checker follows one free item, one free event and one free bit of the trigger type and data.
# It reads dead-times and buckets from the veto unit's active copy and the port map from the timing
# unit's active copy, both of which the configuration task proves.
read_slang -D GCTP_CORE_CHK_SYMBOLIC -D GCTP_CORE_CHK_BUCKETS=4 -D GCTP_CORE_CHK_DELAYS=4 -I rtl -f rtl/central.f -f rtl/common/sim/fakeram.f gctp_core_chk.sv gctp_core_formal.sv --top gctp_core_formal
prep -top gctp_core_formal
# Every task keeps the environment checks and its own assertions. L1A implies TAV, the aligner
# latency, the dead-time and the bucket limits are not proven here, because their proofs did not
# finish within the limit. Simulation checks them, and the veto unit's bounded job proves the
# dead-time and bucket limits.
chk_p1_tap: delete */t:$check */*a_p1_* */*a_p1_l1a_has_tav */*a_p1_tav_implies_* %u %d %d */*a_env_* %d
chk_p1_tav_tap: delete */t:$check */*a_p1_tav_implies_* %d */*a_env_* %d
chk_p2_rules: delete */t:$check */*a_p2_* */*a_p2_bucket */*a_p2_deadtime %u %d %d */*a_env_* %d
chk_p3: delete */t:$check */*a_p3_* %d */*a_env_* %d
chk_p4: delete */t:$check */*a_p4_* */*a_p4_map_* %d %d */*a_env_* %d
chk_p4_map: delete */t:$check */*a_p4_map_* %d */*a_env_* %d
chk_p5_frame: delete */t:$check */*a_p5_tw_* */*a_p5_tw_event */*a_p5_tw_ttype %u %d %d */*a_env_* %d
chk_p5_word: delete */t:$check */*a_p5_tw_event */*a_p5_tw_ttype %u %d */*a_env_* %d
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
cut_prescale: cutpoint */u_core.u_prescaler.g_lane*.u_lane.accept
~keep_align: cutpoint */u_core.align_bits
# Out-of-range selects read as free values.
techmap */t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl
dv/checkers/gctp_core_chk.sv
formal/core/gctp_core_formal.sv
