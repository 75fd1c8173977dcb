+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_counters_set.v
rtl/core/gctp_counters.v
dv/checkers/gctp_ram_sp_checker.sv
dv/checkers/gctp_counters_chk.sv
dv/unit/counters/tb.sv
