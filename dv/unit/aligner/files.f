+incdir+rtl
rtl/common/gctp_event_count.v
rtl/common/gctp_ram_sp.v
rtl/core/gctp_aligner_port.v
rtl/core/gctp_aligner.v
dv/checkers/gctp_event_count_chk.sv
dv/checkers/gctp_aligner_chk.sv
dv/unit/common/sched_driver.sv
dv/unit/aligner/tb.sv
