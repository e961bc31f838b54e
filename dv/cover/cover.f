rtl/pkg/msw_pkg.sv
rtl/pe/msw_wave_pkg.sv
rtl/sched/msw_sched_pkg.sv
rtl/tb_walk/msw_trace_pkg.sv
dv/cover/msw_cpl_cov.sv
dv/cover/msw_pass_cov.sv
dv/cover/msw_slot_cov.sv
dv/cover/msw_sched_cov.sv
dv/cover/msw_link_cov.sv
dv/cover/msw_walk_cov.sv
dv/cover/msw_pe_cov.sv
dv/cover/msw_port_cov.sv
