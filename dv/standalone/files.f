+timescale+1ns/1ps
+incdir+rtl
-f rtl/standalone.f
-f rtl/common/sim/fakeram.f
dv/checkers/gctp_core_chk.sv
dv/checkers/gctp_pattern_gen_chk.sv
dv/checkers/gctp_slave_if_chk.sv
dv/checkers/gctp_veto_chk.sv
dv/standalone/tb.sv
