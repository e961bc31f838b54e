rtl/pkg/msw_pkg.sv
