+incdir+rtl
rtl/common/gctp_event_count.v
rtl/common/gctp_ram_sp.v
rtl/common/gctp_sync.v
rtl/core/gctp_aligner.v
rtl/core/gctp_aligner_port.v
rtl/core/gctp_bunch_group.v
rtl/core/gctp_bunch_tav.v
rtl/core/gctp_bunch_tav_group.v
rtl/core/gctp_cal_arbiter.v
rtl/core/gctp_core.v
rtl/core/gctp_counters.v
rtl/core/gctp_counters_set.v
rtl/core/gctp_generators.v
rtl/core/gctp_histogram.v
rtl/core/gctp_histogram_channel.v
rtl/core/gctp_hot_items.v
rtl/core/gctp_hot_items_lane.v
rtl/core/gctp_matrix.v
rtl/core/gctp_matrix_item_lane.v
rtl/core/gctp_matrix_table.v
rtl/core/gctp_matrix_term_lane.v
rtl/core/gctp_mon_axi.v
rtl/core/gctp_mon_axi_bins.v
rtl/core/gctp_mon_axi_records.v
rtl/core/gctp_mon_axi_tav.v
rtl/core/gctp_monitor.v
rtl/core/gctp_monitor_busy.v
rtl/core/gctp_monitor_freq.v
rtl/core/gctp_prescaler.v
rtl/core/gctp_prescaler_divider.v
rtl/core/gctp_prescaler_lane.v
rtl/core/gctp_radix4_step.v
rtl/core/gctp_readout.v
rtl/core/gctp_readout_queue.v
rtl/core/gctp_readout_reader.v
rtl/core/gctp_readout_slots.v
rtl/core/gctp_readout_stage.v
rtl/core/gctp_regs.v
rtl/core/gctp_regs_axil.v
rtl/core/gctp_regs_decode.v
rtl/core/gctp_regs_file.v
rtl/core/gctp_regs_periphery.v
rtl/core/gctp_regs_shadow.v
rtl/core/gctp_regs_timing.v
rtl/core/gctp_timing.v
rtl/core/gctp_timing_ecr.v
rtl/core/gctp_timing_orbit.v
rtl/core/gctp_timing_seq.v
rtl/core/gctp_timing_word.v
rtl/core/gctp_veto.v
rtl/core/gctp_veto_bucket.v
rtl/core/gctp_veto_partition.v
rtl/core/gctp_veto_table.v
rtl/top/gctp_central.v
