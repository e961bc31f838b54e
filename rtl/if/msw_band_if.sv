interface msw_band_if;
  import msw_pkg::*;

  logic      valid;
  pass_t     pass;
  band_off_t lo;

  modport source(output valid, output pass, output lo);
  modport sink(input valid, input pass, input lo);
endinterface
