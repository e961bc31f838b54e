-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/host/host.f
-f rtl/sched/sched.f
-f rtl/ras/ras.f
-f rtl/dma/dma.f
-f rtl/sbuf/sbuf.f
-f rtl/core/core.f
rtl/top/msw_top.sv
