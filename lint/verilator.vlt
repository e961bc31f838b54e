`verilator_config

// the package holds constants for every unit, so each unit leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/msw_pkg.sv"

// the macro models keep the argument names that tests call flip_bit with
lint_off -rule VARHIDDEN -file "*dv/models/*.sv"

// the descriptor interface carries a field named like the port that holds it
lint_off -rule VARHIDDEN -file "*rtl/if/msw_desc_if.sv" -match "*'desc'*"

// abort is the job protocol's own name for the stop request
lint_off -rule SYMRSVDWORD -file "*rtl/if/msw_job_if.sv" -match "*'abort'*"

// registers are word wide, so the byte offset of a register address is ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msw_axil_if.sv" -match "*'awaddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/msw_axil_if.sv" -match "*'araddr'[1:0]*"

// the walker's prefix sum reads lower levels of its own array, which without dataflow optimization reads as a loop
split_var -module "msw_tb_deposit" -var "sums"

// the band decision chain down a group reads the next core's element of the same array
split_var -module "msw_sched" -var "band_lo_down"
split_var -module "msw_sched" -var "band_sum_down"
split_var -module "msw_sched" -var "band_down"

// the RAM wrapper's shape search names a variable like the pass controller's best cell, which holds the band table
lint_off -rule VARHIDDEN -file "*rtl/common/msw_ram_sp.sv" -match "*'best'*"
