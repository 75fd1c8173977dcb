+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_readout_queue.v
rtl/core/gctp_readout_reader.v
rtl/core/gctp_readout_slots.v
rtl/core/gctp_readout_stage.v
rtl/core/gctp_readout.v
dv/checkers/gctp_ram_sp_checker.sv
dv/checkers/gctp_readout_chk.sv
dv/unit/readout/tb.sv
