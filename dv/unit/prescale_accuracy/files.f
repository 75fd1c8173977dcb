+incdir+rtl
rtl/core/gctp_prescaler_divider.v
rtl/core/gctp_radix4_step.v
rtl/core/gctp_prescaler_lane.v
rtl/core/gctp_prescaler.v
dv/checkers/gctp_prescaler_chk.sv
dv/checkers/gctp_prescaler_lane_chk.sv
dv/unit/prescale_accuracy/tb.sv
