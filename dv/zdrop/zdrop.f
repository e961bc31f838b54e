+incdir+dv/common
rtl/pkg/msw_pkg.sv
rtl/common/msw_ram_1r1w.sv
rtl/common/msw_fifo.sv
-f dv/models/models.f
rtl/pe/msw_zdrop_sel.sv
rtl/pe/msw_zdrop_unit.sv
dv/ref/msw_ref_pkg.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_ram_1r1w_chk.sv
dv/common/msw_common_bind.sv
dv/checkers/msw_zdrop_sel_chk.sv
dv/checkers/msw_zdrop_unit_chk.sv
dv/zdrop/tb_zdrop.sv
