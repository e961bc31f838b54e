[gold]
read_slang rtl/pkg/msw_pkg.sv rtl/sched/msw_sched_pkg.sv rtl/sched/msw_sched_check.sv --top msw_sched_check
prep -top msw_sched_check
memory_map
opt_clean

[gate]
read_slang rtl/pkg/msw_pkg.sv rtl/sched/msw_sched_pkg.sv build/mutants/m88/rtl/sched/msw_sched_check.sv --top msw_sched_check
prep -top msw_sched_check
memory_map
opt_clean

[strategy sat]
use sat
timeout 60
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
