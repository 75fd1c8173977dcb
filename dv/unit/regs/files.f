+incdir+rtl
rtl/core/gctp_regs_axil.v
rtl/core/gctp_regs_decode.v
rtl/core/gctp_regs_file.v
rtl/core/gctp_regs_periphery.v
rtl/core/gctp_regs_shadow.v
rtl/core/gctp_regs_timing.v
rtl/core/gctp_regs.v
dv/checkers/gctp_regs_chk.sv
dv/unit/regs/regs_bench.sv
dv/unit/regs/tb.sv
