+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_pattern_gen.v
dv/checkers/gctp_pattern_gen_chk.sv
dv/unit/common/sched_driver.sv
dv/unit/pattern_gen/tb.sv
