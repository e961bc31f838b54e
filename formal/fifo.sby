[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang msw_fifo.sv msw_formal_fifo.sv --top msw_formal_fifo -G DEPTH=4
depth3: read_slang msw_fifo.sv msw_formal_fifo.sv --top msw_formal_fifo -G DEPTH=3
prep -top msw_formal_fifo
memory_map
opt_clean

[files]
rtl/common/msw_fifo.sv
formal/msw_formal_fifo.sv
