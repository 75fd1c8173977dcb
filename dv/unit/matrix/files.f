+incdir+rtl
-f rtl/common/sim/fakeram.f
rtl/common/gctp_ram_sp.v
rtl/core/gctp_matrix_table.v
rtl/core/gctp_matrix_term_lane.v
rtl/core/gctp_matrix_item_lane.v
rtl/core/gctp_matrix.v
dv/checkers/gctp_ram_sp_checker.sv
dv/checkers/gctp_matrix_chk.sv
dv/unit/matrix/tb.sv
