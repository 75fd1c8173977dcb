+timescale+1ns/1ps
+incdir+rtl
rtl/common/gctp_event_count.v
rtl/core/gctp_timing_orbit.v
rtl/core/gctp_timing_seq.v
rtl/core/gctp_timing_ecr.v
rtl/core/gctp_timing_word.v
rtl/core/gctp_timing.v
dv/checkers/gctp_event_count_chk.sv
dv/checkers/gctp_timing_chk.sv
dv/unit/timing/tb_timing.sv
