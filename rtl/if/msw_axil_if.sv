interface msw_axil_if;
  import msw_pkg::*;

  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [3:0]             wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [1:0]             bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0]             rresp;

  modport manager(
      output awvalid,
      output awaddr,
      output wvalid,
      output wdata,
      output wstrb,
      output bready,
      output arvalid,
      output araddr,
      output rready,
      input awready,
      input wready,
      input bvalid,
      input bresp,
      input arready,
      input rvalid,
      input rdata,
      input rresp
  );

  modport subordinate(
      input awvalid,
      input awaddr,
      input wvalid,
      input wdata,
      input wstrb,
      input bready,
      input arvalid,
      input araddr,
      input rready,
      output awready,
      output wready,
      output bvalid,
      output bresp,
      output arready,
      output rvalid,
      output rdata,
      output rresp
  );
endinterface
