interface msw_desc_if;
  import msw_pkg::*;

  logic        valid;
  logic        ready;
  desc_t       desc;
  logic [15:0] index;

  modport source(output valid, output desc, output index, input ready);
  modport sink(input valid, input desc, input index, output ready);
endinterface
