[tasks]
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang msw_rr_arb.sv msw_formal_rr_arb.sv --top msw_formal_rr_arb -G N=4
n5: read_slang msw_rr_arb.sv msw_formal_rr_arb.sv --top msw_formal_rr_arb -G N=5
prep -top msw_formal_rr_arb
memory_map
opt_clean

[files]
rtl/common/msw_rr_arb.sv
formal/msw_formal_rr_arb.sv
