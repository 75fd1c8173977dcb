+incdir+rtl
rtl/common/gctp_event_count.v
rtl/core/gctp_slave_if.v
dv/checkers/gctp_event_count_chk.sv
dv/checkers/gctp_slave_if_chk.sv
dv/unit/common/sched_driver.sv
dv/unit/slave_if/tb.sv
