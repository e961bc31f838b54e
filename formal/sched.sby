[tasks]
cores4
cores8

[options]
mode prove

[engines]
abc pdr

[script]
cores4: read_slang msw_pkg.sv msw_desc_if.sv msw_dma_job_if.sv msw_job_if.sv msw_rr_arb.sv msw_ram_1r1w.sv msw_sched_pkg.sv msw_sched_check.sv msw_sched_alloc.sv msw_sched_slot.sv msw_sched_dispatch.sv msw_sched.sv msw_formal_sched.sv --top msw_formal_sched -G NUM_CORES=4
cores8: read_slang msw_pkg.sv msw_desc_if.sv msw_dma_job_if.sv msw_job_if.sv msw_rr_arb.sv msw_ram_1r1w.sv msw_sched_pkg.sv msw_sched_check.sv msw_sched_alloc.sv msw_sched_slot.sv msw_sched_dispatch.sv msw_sched.sv msw_formal_sched.sv --top msw_formal_sched -G NUM_CORES=8

# the descriptor check feeds dispatch with any record at any time
cutpoint w:u_sched.check_valid w:u_sched.check_rec w:u_sched.check_busy
# and the job records return any record for a retry
cutpoint w:u_sched.u_dispatch.retry_rec
prep -top msw_formal_sched
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/if/msw_desc_if.sv
rtl/if/msw_dma_job_if.sv
rtl/if/msw_job_if.sv
rtl/common/msw_rr_arb.sv
rtl/common/msw_ram_1r1w.sv
rtl/sched/msw_sched_pkg.sv
rtl/sched/msw_sched_check.sv
rtl/sched/msw_sched_alloc.sv
rtl/sched/msw_sched_slot.sv
rtl/sched/msw_sched_dispatch.sv
rtl/sched/msw_sched.sv
formal/msw_formal_sched.sv
