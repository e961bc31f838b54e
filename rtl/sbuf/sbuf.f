rtl/sbuf/msw_sbuf_bank.sv
rtl/sbuf/msw_sbuf.sv
