[tasks]
bmc: default
lossless
order
cover

# The default task is a bounded proof of 100 cycles from reset: the crossing lock, L1As from the
# first events on with readout busy, the records of the first events through the queue, their
# headers and the end of the first records under any tready. It does not reach a full queue or a
# store span near its limit, which only simulation covers so far. The lossless and order tasks are
# the same properties as unbounded proofs by property-directed reachability; they did not finish,
# so they are not run by default. The store RAM is replaced by a model whose read data is free in
# every cycle: record contents do not matter here, and the header fields that identify a record
# (partition, window and L1ID) come from the record queue. For the same reason the store slots of
# the crossings are free values, which only moves records between zero and stored rows.
[options]
lossless: mode prove
order: mode prove
bmc: mode bmc
bmc: depth 100
cover: mode cover
cover: depth 200

[engines]
lossless: abc pdr
order: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . gctp_defs.vh gctp_ram_sp_free.sv gctp_readout_stage.v gctp_readout_slots.v gctp_readout_queue.v gctp_readout_reader.v gctp_readout.v gctp_readout_formal.sv --top gctp_readout_formal
prep -top gctp_readout_formal
flatten
lossless: delete */t:$check */a_no_overflow */a_queue_owed %u %d
order: delete */t:$check */a_header_* */a_record_length %u %d
cutpoint */dut.crossing_slots */dut.u_reader.slot_valid
memory_map
# Out-of-range selects read as free values.
techmap */t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl/gctp_defs.vh
rtl/core/gctp_readout_stage.v
rtl/core/gctp_readout_slots.v
rtl/core/gctp_readout_queue.v
rtl/core/gctp_readout_reader.v
rtl/core/gctp_readout.v
formal/readout/gctp_ram_sp_free.sv
formal/readout/gctp_readout_formal.sv
