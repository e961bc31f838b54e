[gold]
read_slang rtl/pkg/msw_pkg.sv rtl/tb_walk/msw_trace_pkg.sv rtl/tb_walk/msw_tb_want.sv --top msw_tb_want
prep -top msw_tb_want
memory_map
opt_clean

[gate]
read_slang rtl/pkg/msw_pkg.sv rtl/tb_walk/msw_trace_pkg.sv build/mutants/m44/rtl/tb_walk/msw_tb_want.sv --top msw_tb_want
prep -top msw_tb_want
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
