[tasks]
cores2

[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang msw_pkg.sv msw_sbuf_rd_if.sv msw_sbuf_wr_if.sv msw_fifo.sv msw_rr_arb.sv msw_ecc_enc.sv msw_ecc_dec.sv msw_ram_sp.sv fakeram7_2048x39.sv msw_sbuf_bank.sv msw_sbuf.sv msw_formal_sbuf.sv --top msw_formal_sbuf -G NUM_CORES=2 --blackboxed-module fakeram7_2048x39
# the macros hold any data, so reads return free values
cutpoint -blackbox
cutpoint w:u_sbuf.gen_bank*.u_bank.fill_active
prep -top msw_formal_sbuf
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/if/msw_sbuf_rd_if.sv
rtl/if/msw_sbuf_wr_if.sv
rtl/common/msw_fifo.sv
rtl/common/msw_rr_arb.sv
rtl/common/msw_ecc_enc.sv
rtl/common/msw_ecc_dec.sv
rtl/common/msw_ram_sp.sv
dv/models/fakeram7_2048x39.sv
rtl/sbuf/msw_sbuf_bank.sv
rtl/sbuf/msw_sbuf.sv
formal/msw_formal_sbuf.sv
