[tasks]
part: default
input: default
tbp
symbolic
cover

# Every task is a bounded proof of 290 cycles from reset. The first pass of the reset set takes
# nine crossings, so that depth holds block 0 from the crossing lock, the boundary decided as soon
# as the engine stops draining, the changeover and the whole nine-crossing drain of block 0, closed
# reads of it, and the decision and first crossing of the next boundary. The cover task reaches a
# closed read of a non-zero count in step 255 and the next boundary in step 281.
#
# The default tasks watch the L1A counter of partition 1 (result path) and calibration input 390
# (input path). The tbp task watches TBP of item 11 (stream path, set taken from the stream's
# block flag) and symbolic a free counter of any kind; both are far slower and do not run by
# default. The counter RAMs are replaced by a model that keeps the watched row exactly and reads
# free values from every other row, which only adds behaviour.
[options]
symbolic: mode bmc
symbolic: depth 290
tbp: mode bmc
tbp: depth 290
input: mode bmc
input: depth 290
part: mode bmc
part: depth 290
cover: mode cover
cover: depth 300

[engines]
symbolic: abc bmc3
tbp: abc bmc3
input: abc bmc3
part: abc bmc3
cover: smtbmc yices

[script]
symbolic: read_slang -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
tbp: read_slang -G WATCH_KIND=0 -G WATCH_INDEX=11 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
input: read_slang -G WATCH_KIND=3 -G WATCH_INDEX=390 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
part: read_slang -G WATCH_KIND=5 -G WATCH_INDEX=16 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
cover: read_slang -G WATCH_KIND=0 -G WATCH_INDEX=11 -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_counters_set.v gctp_counters.v gctp_counters_formal.sv --top gctp_counters_formal
prep -top gctp_counters_formal
flatten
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
