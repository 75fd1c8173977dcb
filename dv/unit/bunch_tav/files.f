+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_bunch_tav_group.v
rtl/core/gctp_bunch_tav.v
dv/checkers/gctp_ram_sp_checker.sv
dv/checkers/gctp_bunch_tav_chk.sv
dv/checkers/gctp_bunch_tav_props_chk.sv
dv/unit/bunch_tav/tb.sv
