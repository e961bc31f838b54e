rtl/sched/msw_sched_pkg.sv
rtl/sched/msw_sched_check.sv
rtl/sched/msw_sched_alloc.sv
rtl/sched/msw_sched_slot.sv
rtl/sched/msw_sched_dispatch.sv
rtl/sched/msw_sched.sv
