interface msw_sbuf_rd_if;
  import msw_pkg::*;

  logic        req_valid;
  logic        req_ready;
  sbuf_addr_t  req_addr;

  logic        rsp_valid;
  logic        rsp_ready;
  sbuf_data_t  rsp_data;
  sbuf_lanes_t rsp_poison;

  modport client(
      output req_valid,
      output req_addr,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_poison,
      output rsp_ready
  );

  modport server(
      input req_valid,
      input req_addr,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_poison,
      input rsp_ready
  );

  modport monitor(
      input req_valid,
      input req_addr,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_poison,
      input rsp_ready
  );
endinterface
