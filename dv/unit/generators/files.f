+incdir+rtl
rtl/core/gctp_generators.v
dv/checkers/gctp_generators_chk.sv
dv/unit/common/sched_driver.sv
dv/unit/generators/tb.sv
