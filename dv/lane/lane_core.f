+incdir+dv/common
-f rtl/pe/pe.f
-f dv/models/models.f
dv/ref/msw_ref_pkg.sv
dv/checkers/msw_pe_chk.sv
dv/checkers/msw_pass_ctrl_chk.sv
dv/checkers/msw_zdrop_sel_chk.sv
dv/checkers/msw_zdrop_unit_chk.sv
dv/checkers/msw_pass_result_chk.sv
dv/lane/tb_lane_core.sv
dv/lane/lane_bind.sv
