-f rtl/pe/pe.f
dv/checkers/msw_pass_result_chk.sv
dv/lane/tb_pass_result.sv
