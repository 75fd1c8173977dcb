+incdir+formal/common
-f rtl/central.f
-f rtl/common/sim/fakeram.f
dv/checkers/gctp_core_chk.sv
dv/checkers/gctp_bunch_tav_props_chk.sv
formal/core/gctp_core_formal.sv
formal/core/reach_tb.sv
