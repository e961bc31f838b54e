rtl/host/msw_host_sum.sv
rtl/host/msw_host_counter.sv
rtl/host/msw_host_if.sv
