rtl/pkg/msw_pkg.sv
rtl/if/msw_axil_if.sv
rtl/if/msw_desc_if.sv
rtl/if/msw_dma_job_if.sv
rtl/if/msw_job_if.sv
rtl/common/msw_fifo.sv
rtl/common/msw_ram_1r1w.sv
rtl/common/msw_rr_arb.sv
rtl/host/msw_host_sum.sv
rtl/host/msw_host_counter.sv
rtl/host/msw_host_if.sv
rtl/sched/msw_sched_pkg.sv
rtl/sched/msw_sched_check.sv
rtl/sched/msw_sched_alloc.sv
rtl/sched/msw_sched_slot.sv
rtl/sched/msw_sched_dispatch.sv
rtl/sched/msw_sched.sv
rtl/ras/msw_ras_repeat.sv
rtl/ras/msw_ras_link.sv
rtl/ras/msw_ras.sv
dv/checkers/msw_handshake_chk.sv
dv/checkers/msw_fifo_chk.sv
dv/checkers/msw_ram_1r1w_chk.sv
dv/common/msw_common_bind.sv
dv/checkers/msw_host_if_chk.sv
dv/checkers/msw_sched_chk.sv
dv/checkers/msw_formal_fifo_chk.sv
dv/checkers/msw_formal_rr_arb_chk.sv
dv/checkers/msw_formal_sched_chk.sv
-f dv/models/models.f
dv/common/msw_reg_map_pkg.sv
dv/ref/msw_ref_pkg.sv
dv/common/msw_axil_host.sv
dv/host/tb_host.sv
dv/host/tb_host_full.sv
