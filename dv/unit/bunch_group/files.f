+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_bunch_group.v
dv/checkers/gctp_bunch_group_chk.sv
dv/unit/common/sched_driver.sv
dv/unit/bunch_group/tb.sv
