[tasks]
mask_held: chk_mask_held cut_mask cut_tbp cut_schedule pdr default
tap_raised: chk_tap_raised cut_mask cut_tbp cut_prescale pdr default
mask_latched: chk_mask_latched cut_schedule kind default
mask_search: chk_mask_search cut_schedule search

# The default tasks are unbounded proofs from reset, so they hold for every crossing, orbit error,
# block and host write the environment makes. mask_held proves by property-directed reachability
# that the raise a prescaler lane applies to a beat changes only on the first event of a block and
# is there the mask latched at the decision. tap_raised proves the same way that a raised item's TAP
# implies its TBP. mask_latched proves by k-induction that the latched mask is the flags held in the
# decision cycle ANDed with the active enable, or empty when the decision latches a menu group. Two
# invariants close it: the unit's latched mask equals the checker's expected one, and both take the
# enable in the same cycle. It takes the environment checks as assumptions, which mask_held proves
# with every cut point of mask_latched and more. mask_search is a bounded search at 200 cycles (20
# crossings, enough for a lock, a commit, a decision and the first event after it) for the
# deliberate test bugs only, because a base case of 8 cycles reaches no decision.
[options]
pdr: mode prove
kind: mode prove
kind: depth 8
search: mode bmc
search: depth 200
aigsmt none

[engines]
pdr: abc pdr
kind: smtbmc yices
search: abc bmc3

[script]
# The checker follows every item. The readout, counter, histogram, per-bunch TAV and monitor units
# are black boxes whose outputs are free, and so are the count lanes of the hot-item unit, which leaves its
# candidates free in every cycle. That only adds behaviour.
read_slang -I rtl -f rtl/central.f -f rtl/common/sim/fakeram.f gctp_hot_props_chk.sv gctp_hot_formal.sv --blackboxed-module gctp_readout --blackboxed-module gctp_counters --blackboxed-module gctp_histogram --blackboxed-module gctp_monitor --blackboxed-module gctp_mon_axi --blackboxed-module gctp_bunch_tav --blackboxed-module gctp_hot_items_lane --top gctp_hot_formal
hierarchy -top gctp_hot_formal
cutpoint -blackbox
# Every task keeps the environment checks and its own assertions.
chk_mask_held: delete */t:$check */*a_hot_mask_held */*a_hot_mask_loaded %u %d */*a_env_* %d
chk_tap_raised: delete */t:$check */*a_hot_tap_raised */*a_hot_tap_follows_tbp %u %d */*a_env_* %d
chk_mask_latched: delete */t:$check */*a_hot_mask_latched */*a_inv_hot_* %u %d */*a_env_* %d
chk_mask_latched: chformal -assert2assume */*a_env_*
chk_mask_search: delete */t:$check */*a_hot_mask_latched %d */*a_env_* %d
# Cut points free what a task does not look at. The mask and TBP tasks take any mask from the
# hot-item unit and any TBP bits, and the TAP task any accept of the prescaler lanes, so it holds
# for every raised prescale and cut. The schedule cuts give any orbit number, orbit error and
# automatic block end, and a window commit at the end of any crossing. Readout busy and the counter
# drain are always free.
cutpoint */u_core.readout_busy */u_core.cnt_draining */u_core.item_bits
cut_mask: cutpoint */u_core.hot_mask_next
cut_tbp: cutpoint */u_core.tbp_bits
cut_prescale: cutpoint */u_core.u_prescaler.g_lane*.u_lane.accept
cut_schedule: cutpoint */u_core.orbit_number */u_core.dec_orbit_busy */u_core.u_timing.u_seq.auto_due_reg
cut_schedule: cutpoint */u_core.u_hot_items.previous_orbit_reg */u_core.u_hot_items.pending_ok_now
prep -top gctp_hot_formal
techmap */t:$shiftx
setundef -anyseq
memory_map
opt_clean

[files]
rtl
dv/checkers/gctp_hot_props_chk.sv
formal/hot/gctp_hot_formal.sv
formal/common/gctp_core_env.svh
