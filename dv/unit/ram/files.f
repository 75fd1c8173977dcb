-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
dv/checkers/gctp_ram_sp_checker.sv
dv/unit/ram/ram_harness.sv
dv/unit/ram/tb.sv
