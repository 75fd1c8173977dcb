+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_histogram_channel.v
rtl/core/gctp_histogram.v
rtl/core/gctp_mon_axi_bins.v
rtl/core/gctp_mon_axi_records.v
rtl/core/gctp_mon_axi_tav.v
rtl/core/gctp_mon_axi.v
dv/checkers/gctp_ram_sp_checker.sv
dv/checkers/gctp_histogram_chk.sv
dv/checkers/gctp_mon_axi_chk.sv
dv/unit/histogram/pair.sv
dv/unit/histogram/tb.sv
