-f rtl/pe/pe.f
-f dv/models/models.f
dv/lane/tb_band_ctrl.sv
