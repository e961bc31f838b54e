interface msw_band_rd_if;
  import msw_pkg::*;

  logic      read;
  pass_t     pass;
  band_off_t lo;
  band_off_t prev;

  modport client(output read, output pass, input lo, input prev);
  modport server(input read, input pass, output lo, output prev);
endinterface
