[tasks]
bmc
fast
cover
follow

[options]
bmc: mode bmc
bmc: depth 20
fast: mode bmc
fast: depth 20
cover: mode cover
cover: depth 22
follow: mode cover
follow: depth 22

[engines]
bmc: abc bmc3
fast: abc bmc3
cover: smtbmc yices
follow: smtbmc yices

[script]
bmc: read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_ring_link_end.sv msw_formal_ring_pair.sv --top msw_formal_ring_pair
cover: read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_ring_link_end.sv msw_formal_ring_pair.sv --top msw_formal_ring_pair
follow: read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_ring_link_end.sv msw_formal_ring_pair.sv --top msw_formal_ring_pair -G TIMEOUT=2 -G FOLLOW_COVER=1
fast: read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_ring_link_end.sv msw_formal_ring_pair.sv --top msw_formal_ring_pair -G TIMEOUT=2
# check words are free, the harness ties them to the lost flits
cutpoint w:u_a_tx.body_crc w:u_b_tx.body_crc w:u_a_rx.rx_crc w:u_b_rx.rx_crc
prep -top msw_formal_ring_pair
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/common/msw_crc16.sv
rtl/common/msw_fifo.sv
rtl/ring/msw_ring_link_tx.sv
rtl/ring/msw_ring_link_rx.sv
rtl/ring/msw_ring_link_end.sv
formal/msw_formal_ring_pair.sv
