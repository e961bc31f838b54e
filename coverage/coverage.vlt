`verilator_config

// testbench code counts no lines or branches, its cover points still count
coverage_off -file "dv/*"
