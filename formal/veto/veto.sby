# From the repository root: sby -f formal/veto/veto.sby -d build/formal/veto_<task> <task>
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 120
cover: mode cover
cover: depth 60

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . gctp_defs.vh gctp_veto_bucket.v gctp_veto_partition.v gctp_veto_table.v gctp_veto.v veto_formal.sv --top veto_formal
prep -top veto_formal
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
formal/veto/veto_formal.sv
