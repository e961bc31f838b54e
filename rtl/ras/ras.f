rtl/ras/msw_ras.sv
