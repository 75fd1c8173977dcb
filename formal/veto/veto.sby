[tasks]
prove
cover: default

# The proof is bounded at 120 cycles from reset, twelve crossings with results for the first nine
# events, which is longer than the dead-times and bucket windows the harness allows. The core job
# proves the same rules unbounded inside the core, so the bounded proof does not run by default.
# The cover task reaches an L1A in both partitions, an L1A just past a dead-time of one, the
# dead-time and bucket vetoes, a masked-out busy and a TAV. None of them is reachable before step
# 32, so the cover task looks for them from step 30 on.
# Yosys writes the cover traces from each witness with its sim pass, which also replays the
# witness. The prover's own trace dump read back every signal of every step and took most of the
# cover task's time.
[options]
prove: mode bmc
prove: depth 120
cover: mode cover
cover: depth 60
cover: skip 30
cover: vcd_sim on

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . gctp_defs.vh gctp_veto_bucket.v gctp_veto_partition.v gctp_veto_table.v gctp_veto.v gctp_veto_formal.sv --top gctp_veto_formal
prep -top gctp_veto_formal
flatten
memory_map
# Out-of-range selects read as free values. The rest stays word-level for the SMT solver, which
# took twice as long on a model mapped to gates.
techmap */t:$shiftx
setundef -anyseq

[files]
rtl/gctp_defs.vh
rtl/core/gctp_veto_bucket.v
rtl/core/gctp_veto_partition.v
rtl/core/gctp_veto_table.v
rtl/core/gctp_veto.v
formal/veto/gctp_veto_formal.sv
