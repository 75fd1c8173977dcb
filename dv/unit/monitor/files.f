+incdir+rtl
rtl/common/gctp_sync.v
rtl/core/gctp_monitor_freq.v
rtl/core/gctp_monitor_busy.v
rtl/core/gctp_monitor.v
dv/checkers/gctp_monitor_chk.sv
dv/unit/monitor/tb.sv
