[tasks]
outstanding4
outstanding3

[options]
mode prove

[engines]
abc pdr

[script]
outstanding4: read_slang msw_pkg.sv msw_sbuf_wr_if.sv msw_fifo.sv msw_sbuf_wr_mux.sv msw_formal_sbuf_wr_mux.sv --top msw_formal_sbuf_wr_mux -G OUTSTANDING=4
outstanding3: read_slang msw_pkg.sv msw_sbuf_wr_if.sv msw_fifo.sv msw_sbuf_wr_mux.sv msw_formal_sbuf_wr_mux.sv --top msw_formal_sbuf_wr_mux -G OUTSTANDING=3
prep -top msw_formal_sbuf_wr_mux
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/if/msw_sbuf_wr_if.sv
rtl/common/msw_fifo.sv
rtl/core/msw_sbuf_wr_mux.sv
formal/msw_formal_sbuf_wr_mux.sv
