TESTS += host_regs host_perf host_invalid host_alloc host_wdog host_retry host_results host_drain host_abort host_abort_retry host_isolate host_ras host_reset host_random host_retry_refused host_counter host_abort_waiting host_abort_phases host_wdog_walk host_random_seed2 host_full_regs host_full_wdog host_full_results host_full_random

host_regs.files := dv/host/host.f
host_regs.top := tb_host
host_regs.args := +test=regs +name=host_regs
host_regs.seed := 1

host_perf.files := dv/host/host.f
host_perf.top := tb_host
host_perf.args := +test=perf +name=host_perf
host_perf.seed := 1

host_invalid.files := dv/host/host.f
host_invalid.top := tb_host
host_invalid.args := +test=invalid +name=host_invalid
host_invalid.seed := 1

host_alloc.files := dv/host/host.f
host_alloc.top := tb_host
host_alloc.args := +test=alloc +name=host_alloc
host_alloc.seed := 1

host_wdog.files := dv/host/host.f
host_wdog.top := tb_host
host_wdog.args := +test=wdog +name=host_wdog
host_wdog.seed := 1

host_retry.files := dv/host/host.f
host_retry.top := tb_host
host_retry.args := +test=retry +name=host_retry
host_retry.seed := 1

host_results.files := dv/host/host.f
host_results.top := tb_host
host_results.args := +test=results +name=host_results
host_results.seed := 1

host_drain.files := dv/host/host.f
host_drain.top := tb_host
host_drain.args := +test=drain +name=host_drain
host_drain.seed := 1

host_abort.files := dv/host/host.f
host_abort.top := tb_host
host_abort.args := +test=abort +name=host_abort
host_abort.seed := 1

host_abort_retry.files := dv/host/host.f
host_abort_retry.top := tb_host
host_abort_retry.args := +test=abort_retry +name=host_abort_retry
host_abort_retry.seed := 1

host_isolate.files := dv/host/host.f
host_isolate.top := tb_host
host_isolate.args := +test=isolate +name=host_isolate
host_isolate.seed := 1

host_ras.files := dv/host/host.f
host_ras.top := tb_host
host_ras.args := +test=ras +name=host_ras
host_ras.seed := 1

host_reset.files := dv/host/host.f
host_reset.top := tb_host
host_reset.args := +test=reset +name=host_reset
host_reset.seed := 1

host_random.files := dv/host/host.f
host_random.top := tb_host
host_random.args := +test=random +name=host_random
host_random.seed := 1

host_random_seed2.files := dv/host/host.f
host_random_seed2.top := tb_host
host_random_seed2.args := +test=random +name=host_random_seed2
host_random_seed2.seed := 2

host_retry_refused.files := dv/host/host.f
host_retry_refused.top := tb_host
host_retry_refused.args := +test=retry_refused +name=host_retry_refused
host_retry_refused.seed := 1

host_counter.files := dv/host/host.f
host_counter.top := tb_host
host_counter.args := +test=counter +name=host_counter
host_counter.seed := 1

host_abort_waiting.files := dv/host/host.f
host_abort_waiting.top := tb_host
host_abort_waiting.args := +test=abort_waiting +name=host_abort_waiting
host_abort_waiting.seed := 1

host_abort_phases.files := dv/host/host.f
host_abort_phases.top := tb_host
host_abort_phases.args := +test=abort_phases +name=host_abort_phases
host_abort_phases.seed := 1

host_wdog_walk.files := dv/host/host.f
host_wdog_walk.top := tb_host
host_wdog_walk.args := +test=wdog_walk +name=host_wdog_walk
host_wdog_walk.seed := 1

host_full_regs.files := dv/host/host.f
host_full_regs.top := tb_host_full
host_full_regs.args := +test=regs +name=host_full_regs
host_full_regs.seed := 1

host_full_wdog.files := dv/host/host.f
host_full_wdog.top := tb_host_full
host_full_wdog.args := +test=wdog +name=host_full_wdog
host_full_wdog.seed := 1

host_full_results.files := dv/host/host.f
host_full_results.top := tb_host_full
host_full_results.args := +test=results +name=host_full_results
host_full_results.seed := 1

host_full_random.files := dv/host/host.f
host_full_random.top := tb_host_full
host_full_random.args := +test=random +name=host_full_random
host_full_random.seed := 1
