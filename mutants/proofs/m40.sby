[tasks]
pes16
pes64

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
pes16: read_slang msw_pkg.sv msw_trace_pkg.sv msw_tb_path.sv m40_path_chk.sv m40_path.sv --top m40_path -G PES=16
pes64: read_slang msw_pkg.sv msw_trace_pkg.sv msw_tb_path.sv m40_path_chk.sv m40_path.sv --top m40_path -G PES=64
prep -top m40_path
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/tb_walk/msw_trace_pkg.sv
rtl/tb_walk/msw_tb_path.sv
mutants/proofs/m40_path_chk.sv
mutants/proofs/m40_path.sv
