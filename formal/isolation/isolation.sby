[tasks]
busy: default
calibration: default
timing_word: default
calibration_map

# Every task is an unbounded proof from reset by property-directed reachability, so it holds for
# every crossing, block, busy pattern, calibration request and host write. The time limit is the
# one of the formal target. The model takes the shadow registers from the register block and
# follows its own copy of their active values. The calibration task checks each grant against the
# arbiter's own copy of the port map; the calibration_map task, which ties that copy and the
# calibration inputs to the port map of the event's block, did not finish within 20 minutes and
# does not run by default.
[options]
mode prove
aigsmt none

[engines]
abc pdr

[script]
# The readout, counter, histogram, per-bunch TAV and monitor units are black boxes whose outputs are
# free, which only adds behaviour. The trigger path sees them only through readout busy and the counter drain.
~calibration_map: read_slang -I rtl -f rtl/central.f -f rtl/common/sim/fakeram.f gctp_isolation_formal.sv --blackboxed-module gctp_readout --blackboxed-module gctp_counters --blackboxed-module gctp_histogram --blackboxed-module gctp_monitor --blackboxed-module gctp_mon_axi --blackboxed-module gctp_bunch_tav --top gctp_isolation_formal
calibration_map: read_slang -D GCTP_ISOLATION_FREE_MAP -I rtl -f rtl/central.f -f rtl/common/sim/fakeram.f gctp_isolation_formal.sv --blackboxed-module gctp_readout --blackboxed-module gctp_counters --blackboxed-module gctp_histogram --blackboxed-module gctp_monitor --blackboxed-module gctp_mon_axi --blackboxed-module gctp_bunch_tav --top gctp_isolation_formal
hierarchy -top gctp_isolation_formal
cutpoint -blackbox
busy: delete */t:$check */*a_busy_masked */*a_veto_sources %u */*a_env_* %u %d
calibration: delete */t:$check */*a_cal_local */*a_cal_one_grant */*a_cal_events_only %u %u */*a_env_* %u %d
calibration_map: delete */t:$check */*a_cal_map */*a_cal_input %u */*a_env_* %u %d
timing_word: delete */t:$check */*a_tw_calibration */*a_env_* %u %d
# Cut points free the stages the properties do not look at, which only adds behaviour. The item
# and TAP streams, readout busy and the counter drain become free values, and so does the
# bunch-group word the arbiter reads, so every calibration slot pattern is covered.
cutpoint */u_core.align_bits */u_core.item_bits */u_core.tap_bits
cutpoint */u_core.readout_busy */u_core.cnt_draining */u_core.bg_bits_next
# Bucket states only reach the veto through their full flags, which the busy task frees. The
# calibration turn decides only whether a slot opens, not who is granted or where the grant goes,
# so the calibration tasks grant in every orbit. The timing-word task frees the veto results. The
# calibration and timing-word tasks free the shadow port map. The map task holds the free map
# still from the third cycle of the hold window on, as the register block keeps it, so the proof
# does not have to rediscover the register block's write path.
busy: cutpoint */u_core.u_veto.g_part*.u_partition.g_bucket*.u_bucket.full
calibration: cutpoint */u_core.u_cal_arbiter.turn_match */u_core.cfg_port_partition
calibration_map: cutpoint */u_core.u_cal_arbiter.turn_match */u_core.cfg_port_partition
timing_word: cutpoint */u_core.u_cal_arbiter.turn_match */u_core.res_l1a */u_core.res_ttype
timing_word: cutpoint */u_core.cfg_port_partition
# Checks and cut points go first, so the optimization works on the smaller design.
prep -top gctp_isolation_formal
techmap */t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl
formal/isolation/gctp_isolation_formal.sv
formal/common/gctp_core_env.svh
