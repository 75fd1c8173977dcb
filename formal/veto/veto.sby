[tasks]
prove
cover

# The proof is bounded at 120 cycles from reset, twelve crossings with results for the first nine
# events, which is longer than the dead-times and bucket windows the harness allows.
[options]
prove: mode bmc
prove: depth 120
cover: mode cover
cover: depth 60

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . gctp_defs.vh gctp_veto_bucket.v gctp_veto_partition.v gctp_veto_table.v gctp_veto.v gctp_veto_formal.sv --top gctp_veto_formal
prep -top gctp_veto_formal
flatten
memory_map
techmap
setundef -anyseq

[files]
rtl/gctp_defs.vh
rtl/core/gctp_veto_bucket.v
rtl/core/gctp_veto_partition.v
rtl/core/gctp_veto_table.v
rtl/core/gctp_veto.v
formal/veto/gctp_veto_formal.sv
