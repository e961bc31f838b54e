[tasks]
bmc

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang msw_pkg.sv msw_crc16.sv msw_fifo.sv msw_ring_link_tx.sv msw_ring_link_rx.sv msw_formal_ring_link.sv --top msw_formal_ring_link
# check words are free, the harness ties them to the lost flits
cutpoint w:u_a_tx.body_crc w:u_b_tx.body_crc w:u_a_rx.rx_crc w:u_b_rx.rx_crc
prep -top msw_formal_ring_link
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/common/msw_crc16.sv
rtl/common/msw_fifo.sv
rtl/ring/msw_ring_link_tx.sv
rtl/ring/msw_ring_link_rx.sv
formal/msw_formal_ring_link.sv
