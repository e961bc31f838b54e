[gold]
read_slang rtl/pkg/msw_pkg.sv rtl/pe/msw_wave_pkg.sv rtl/pe/msw_best_reduce.sv --top msw_best_reduce
prep -top msw_best_reduce
memory_map
opt_clean

[gate]
read_slang rtl/pkg/msw_pkg.sv rtl/pe/msw_wave_pkg.sv build/mutants/m122/rtl/pe/msw_best_reduce.sv --top msw_best_reduce
prep -top msw_best_reduce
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
