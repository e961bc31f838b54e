[gold]
read_slang rtl/pkg/msw_pkg.sv rtl/tb_walk/msw_trace_pkg.sv rtl/tb_store/msw_tb_pack.sv --top msw_tb_pack
prep -top msw_tb_pack
memory_map
opt_clean

[gate]
read_slang rtl/pkg/msw_pkg.sv rtl/tb_walk/msw_trace_pkg.sv build/mutants/m19/rtl/tb_store/msw_tb_pack.sv --top msw_tb_pack
prep -top msw_tb_pack
memory_map
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
