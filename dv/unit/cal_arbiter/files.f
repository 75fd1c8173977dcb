+incdir+rtl
rtl/core/gctp_radix4_step.v
rtl/core/gctp_cal_arbiter.v
dv/checkers/gctp_cal_arbiter_chk.sv
dv/unit/cal_arbiter/tb.sv
