[tasks]
prove: default
cover: default
bmc

# The prove task proves the per-bunch TAV properties unbounded by induction of length 2, for a free
# item and crossing number of the formal size. Its invariants tie the written flags, the event and
# beat stages, the tracked word of each set and the read pipeline to the harness's ghost count of
# each block parity in every reachable state. The banks are replaced by a model that keeps the
# tracked word exactly and reads free values from every other word, which only adds behaviour. The
# cover task reaches a checked closed read of a count of two (step 67). The bmc task checks the
# properties alone, without the invariants, for 60 cycles from reset, and serves the deliberate test
# bugs tav1 and tav2, which it finds at cycle 46. Property-directed reachability on the properties
# alone reached frame 48 in four CPU minutes without an answer.
[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 70
bmc: mode bmc
bmc: depth 60
bmc: aigsmt none

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang -I . gctp_defs.vh gctp_ram_sp_watch.sv gctp_bunch_tav_group.v gctp_bunch_tav.v gctp_bunch_tav_formal.sv --top gctp_bunch_tav_formal
prep -top gctp_bunch_tav_formal
flatten
bmc: delete */t:$check r:FLAVOR=assert %i */a_tav_* %d
memory_map
# Out-of-range selects read as free values.
techmap */t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl/gctp_defs.vh
rtl/core/gctp_bunch_tav_group.v
rtl/core/gctp_bunch_tav.v
formal/counters/gctp_ram_sp_watch.sv
formal/bunch_tav/gctp_bunch_tav_formal.sv
