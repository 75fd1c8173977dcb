+incdir+rtl
rtl/common/gctp_sync.v
rtl/core/gctp_veto_bucket.v
rtl/core/gctp_veto_partition.v
rtl/core/gctp_veto_table.v
rtl/core/gctp_veto.v
dv/checkers/gctp_veto_chk.sv
dv/unit/veto/tb.sv
