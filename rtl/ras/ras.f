rtl/ras/msw_ras_repeat.sv
rtl/ras/msw_ras_link.sv
rtl/ras/msw_ras.sv
