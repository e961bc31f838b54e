[tasks]
clean
error1

[options]
mode bmc
clean: depth 30
error1: depth 28

[engines]
abc bmc3

[script]
clean: read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_formal_ring_link_progress.sv --top msw_formal_ring_link_progress -G MAX_ERRORS=0 -G FIRST_BOUND=3
error1: read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_formal_ring_link_progress.sv --top msw_formal_ring_link_progress -G MAX_ERRORS=1 -G FIRST_BOUND=3 -G ERROR_BOUND=7
# check words are free, the harness ties them to the lost flits
cutpoint w:u_a_tx.body_crc w:u_b_tx.body_crc w:u_a_rx.rx_crc w:u_b_rx.rx_crc
prep -top msw_formal_ring_link_progress
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/common/msw_crc16.sv
rtl/common/msw_fifo.sv
rtl/ring/msw_ring_link_tx.sv
rtl/ring/msw_ring_link_rx.sv
formal/msw_formal_ring_link_progress.sv
