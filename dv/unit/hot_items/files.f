+incdir+rtl
rtl/core/gctp_hot_items_lane.v
rtl/core/gctp_hot_items.v
dv/unit/hot_items/tb.sv
dv/checkers/gctp_hot_items_chk.sv
dv/checkers/gctp_hot_items_lane_chk.sv
