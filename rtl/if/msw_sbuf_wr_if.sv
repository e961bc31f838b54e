interface msw_sbuf_wr_if;
  import msw_pkg::*;

  logic        req_valid;
  logic        req_ready;
  sbuf_addr_t  req_addr;
  sbuf_data_t  req_data;
  sbuf_lanes_t req_lanes;
  logic        req_spill;

  logic        ack;

  modport client(
      output req_valid,
      output req_addr,
      output req_data,
      output req_lanes,
      output req_spill,
      input req_ready,
      input ack
  );

  modport server(
      input req_valid,
      input req_addr,
      input req_data,
      input req_lanes,
      input req_spill,
      output req_ready,
      output ack
  );

  modport monitor(
      input req_valid,
      input req_addr,
      input req_data,
      input req_lanes,
      input req_spill,
      input req_ready,
      input ack
  );
endinterface
