[tasks]
tbp: default
tap: default
tav: default
input: default
busy: default
part: default
bmc
cover: default

# The six proof tasks prove conservation unbounded, each for one counter of its kind, by induction
# of length 3: TBP of item 11, TAP of item 6, TAV of item 15, calibration input 390, busy input 1
# and the L1A counter of partition 1. The harness keeps a reference count per block parity, and its
# invariants tie the front counter, the flush snapshot, the add pipeline and the RAM word of the
# watched counter to that count in every reachable state. A free counter of any kind (WATCH_KIND
# unset) did not finish induction within 15 minutes, so it is not a task. The counter RAMs are
# replaced by a model that keeps the watched row exactly and reads free values from every other row,
# which only adds behaviour. The cover task reaches a closed read of a non-zero count, the next
# boundary and an L1A on its first crossing, none of them before step 255, so it looks for them
# from step 250 on. The bmc task checks the properties alone, without the invariants, on TBP of
# item 11 for 200 cycles from reset, and serves the deliberate test bug p5, which it finds at cycle
# 197. A run on the design as it is passed cycles 0 to 196 in five CPU minutes and did not finish
# cycle 197 in ten more.
# Yosys writes the cover traces from each witness with its sim pass, which also replays the
# witness. The prover's own trace dump read back every signal of every step and took most of the
# cover task's time.
[options]
tbp: mode prove
tbp: depth 3
tap: mode prove
tap: depth 3
tav: mode prove
tav: depth 3
input: mode prove
input: depth 3
busy: mode prove
busy: depth 3
part: mode prove
part: depth 3
bmc: mode bmc
bmc: depth 200
cover: mode cover
cover: depth 330
cover: skip 250
cover: vcd_sim on

[engines]
tbp: smtbmc yices
tap: smtbmc yices
tav: smtbmc yices
input: smtbmc yices
busy: smtbmc yices
part: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
tbp: read_slang -G WATCH_KIND=0 -G WATCH_INDEX=11 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
tap: read_slang -G WATCH_KIND=1 -G WATCH_INDEX=6 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
tav: read_slang -G WATCH_KIND=2 -G WATCH_INDEX=15 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
input: read_slang -G WATCH_KIND=3 -G WATCH_INDEX=390 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
busy: read_slang -G WATCH_KIND=4 -G WATCH_INDEX=1 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
part: read_slang -G WATCH_KIND=5 -G WATCH_INDEX=16 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
bmc: read_slang -G WATCH_KIND=0 -G WATCH_INDEX=11 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
cover: read_slang -G WATCH_KIND=0 -G WATCH_INDEX=11 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
prep -top gctp_counters_formal
flatten
bmc: delete */t:$check r:FLAVOR=assert %i */a_write_conserves */a_drain_front */a_counters_* %u %u %d
memory_map
# Out-of-range selects read as free values.
techmap */t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl/gctp_defs.vh
rtl/core/gctp_counters_set.v
rtl/core/gctp_counters.v
formal/counters/gctp_ram_sp_watch.sv
formal/counters/gctp_counters_formal.sv
