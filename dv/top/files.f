+timescale+1ns/1ps
+incdir+rtl
+incdir+dv/top
-f rtl/central.f
-f rtl/common/sim/fakeram.f
dv/checkers/gctp_aligner_chk.sv
dv/checkers/gctp_bunch_group_chk.sv
dv/checkers/gctp_bunch_tav_chk.sv
dv/checkers/gctp_cal_arbiter_chk.sv
dv/checkers/gctp_core_chk.sv
dv/checkers/gctp_event_count_chk.sv
dv/checkers/gctp_formal_props_chk.sv
dv/checkers/gctp_hot_props_chk.sv
dv/checkers/gctp_bunch_tav_props_chk.sv
dv/checkers/gctp_counters_chk.sv
dv/checkers/gctp_generators_chk.sv
dv/checkers/gctp_histogram_chk.sv
dv/checkers/gctp_hot_items_chk.sv
dv/checkers/gctp_hot_items_lane_chk.sv
dv/checkers/gctp_matrix_chk.sv
dv/checkers/gctp_mon_axi_chk.sv
dv/checkers/gctp_monitor_chk.sv
dv/checkers/gctp_prescaler_chk.sv
dv/checkers/gctp_prescaler_lane_chk.sv
dv/checkers/gctp_readout_chk.sv
dv/checkers/gctp_ram_sp_checker.sv
dv/checkers/gctp_regs_chk.sv
dv/checkers/gctp_timing_chk.sv
dv/checkers/gctp_veto_chk.sv
dv/top/gctp_tb_pkg.sv
dv/top/gctp_tb_beam.sv
dv/top/gctp_tb_sources.sv
dv/top/gctp_tb_serializers.sv
dv/top/gctp_tb_axil.sv
dv/top/gctp_tb_monitor_port.sv
dv/top/gctp_tb_records.sv
dv/top/gctp_tb_tav_monitor.sv
dv/top/tb.sv
