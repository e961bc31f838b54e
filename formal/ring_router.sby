[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang msw_pkg.sv msw_rr_arb.sv msw_ring_router.sv msw_formal_ring_router.sv --top msw_formal_ring_router
prep -top msw_formal_ring_router
memory_map
opt_clean

[files]
rtl/pkg/msw_pkg.sv
rtl/common/msw_rr_arb.sv
rtl/ring/msw_ring_router.sv
formal/msw_formal_ring_router.sv
