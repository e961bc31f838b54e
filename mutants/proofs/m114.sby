[tasks]
drawn
mutant
reach

[options]
drawn: mode prove
mutant: mode prove
reach: mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
drawn: read_slang msw_pkg.sv msw_wave_pkg.sv msw_pass_plan_if.sv msw_flit_stream_if.sv msw_best_reduce.sv msw_pass_result.sv m114_result.sv --top m114_result
mutant: read_slang -D M114_MUTANT msw_pkg.sv msw_wave_pkg.sv msw_pass_plan_if.sv msw_flit_stream_if.sv msw_best_reduce.sv mutant.sv m114_result.sv --top m114_result
reach: read_slang -D M114_REACH msw_pkg.sv msw_wave_pkg.sv msw_pass_plan_if.sv msw_flit_stream_if.sv msw_best_reduce.sv msw_pass_result.sv m114_result.sv --top m114_result
prep -top m114_result
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/pe/msw_wave_pkg.sv
rtl/if/msw_pass_plan_if.sv
rtl/if/msw_flit_stream_if.sv
rtl/pe/msw_best_reduce.sv
rtl/pe/msw_pass_result.sv
build/proofs/m114/mutant.sv
mutants/proofs/m114_result.sv
