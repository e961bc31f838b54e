[tasks]
pes16
pes32
pes64
reach16
unchecked16

[options]
pes16: mode prove
pes32: mode prove
pes64: mode prove
unchecked16: mode prove
reach16: mode cover
depth 12
unchecked16: expect fail

[engines]
smtbmc bitwuzla

[script]
pes16: read_slang msw_pkg.sv msw_wave_pkg.sv msw_sched_pkg.sv msw_fifo.sv msw_pass_plan_if.sv msw_row_segment_if.sv msw_sched_check.sv msw_pass_plan.sv msw_row_segment.sv msw_row_source.sv mutant.sv m22_source.sv --top m22_source -G PES=16
pes32: read_slang msw_pkg.sv msw_wave_pkg.sv msw_sched_pkg.sv msw_fifo.sv msw_pass_plan_if.sv msw_row_segment_if.sv msw_sched_check.sv msw_pass_plan.sv msw_row_segment.sv msw_row_source.sv mutant.sv m22_source.sv --top m22_source -G PES=32
pes64: read_slang msw_pkg.sv msw_wave_pkg.sv msw_sched_pkg.sv msw_fifo.sv msw_pass_plan_if.sv msw_row_segment_if.sv msw_sched_check.sv msw_pass_plan.sv msw_row_segment.sv msw_row_source.sv mutant.sv m22_source.sv --top m22_source -G PES=64
reach16: read_slang -D M22_REACH msw_pkg.sv msw_wave_pkg.sv msw_sched_pkg.sv msw_fifo.sv msw_pass_plan_if.sv msw_row_segment_if.sv msw_sched_check.sv msw_pass_plan.sv msw_row_segment.sv msw_row_source.sv mutant.sv m22_source.sv --top m22_source -G PES=16
unchecked16: read_slang -D M22_UNCHECKED msw_pkg.sv msw_wave_pkg.sv msw_sched_pkg.sv msw_fifo.sv msw_pass_plan_if.sv msw_row_segment_if.sv msw_sched_check.sv msw_pass_plan.sv msw_row_segment.sv msw_row_source.sv mutant.sv m22_source.sv --top m22_source -G PES=16
prep -top m22_source
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/pe/msw_wave_pkg.sv
rtl/sched/msw_sched_pkg.sv
rtl/common/msw_fifo.sv
rtl/if/msw_pass_plan_if.sv
rtl/pe/msw_row_segment_if.sv
rtl/sched/msw_sched_check.sv
rtl/pe/msw_pass_plan.sv
rtl/pe/msw_row_segment.sv
rtl/pe/msw_row_source.sv
build/proofs/m22/mutant.sv
mutants/proofs/m22_source.sv
