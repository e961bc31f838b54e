interface msw_flit_stream_if;
  import msw_pkg::*;

  logic                      valid;
  logic                      ready;
  flit_hdr_t                 hdr;
  logic [FLIT_PAYLOAD_W-1:0] payload;

  modport source(output valid, output hdr, output payload, input ready);
  modport sink(input valid, input hdr, input payload, output ready);
  modport monitor(input valid, input hdr, input payload, input ready);
endinterface
