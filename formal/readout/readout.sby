[tasks]
records: default
cover: default
bmc

# The records task proves the properties unbounded by induction of length 1: its invariants tie the
# record queue, the L1ID fill and the reader's pipeline to the record numbers of the harness in
# every reachable state. Its step runs on bitwuzla, which takes about half a minute where yices did
# not finish in 12 minutes. The cover task reaches readout busy with eight records owed, the header
# of the second record, and a full queue of 16 owed records with tready low. The bmc task checks the
# properties alone, without the invariants, for 100 cycles from reset, which takes the first records
# through the queue and the reader up to the header of the second record out (cycle 96 in the cover
# task), and serves the deliberate test bug p6, which it finds at cycle 97. A run on the design as
# it is passed 110 cycles.
#
# The store RAM is replaced by a model whose read data is free in every cycle: record contents do
# not matter here, and the header fields that identify a record (partition, window and L1ID) come
# from the record queue. For the same reason the store slots of the crossings are free values,
# which covers every state of the slot allocation, the store at its 80 crossings included, and
# only moves records between zero and stored rows. A record needs no slot to be queued.
#
# Yosys writes the cover traces from each witness with its sim pass, which also replays the
# witness. The prover's own trace dump read back every signal of every step and took most of the
# cover task's time.
[options]
records: mode prove
records: depth 1
cover: mode cover
cover: depth 135
cover: skip 90
cover: vcd_sim on
bmc: mode bmc
bmc: depth 100

[engines]
records: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc: abc bmc3

[script]
read_slang -I . gctp_defs.vh gctp_ram_sp_free.sv gctp_readout_stage.v gctp_readout_slots.v gctp_readout_queue.v gctp_readout_reader.v gctp_readout.v gctp_readout_formal.sv --top gctp_readout_formal
prep -top gctp_readout_formal
flatten
bmc: delete */t:$check r:FLAVOR=assert %i */a_records_* */a_header_* */a_record_length */a_queue_owed %u %u %u %d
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
