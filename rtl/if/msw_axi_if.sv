interface msw_axi_if;
  import msw_pkg::*;

  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic [3:0]            arcache;
  logic [2:0]            arprot;

  logic                  rvalid;
  logic                  rready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [3:0]            awcache;
  logic [2:0]            awprot;

  logic                    wvalid;
  logic                    wready;
  logic [AXI_DATA_W-1:0]   wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;

  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;

  modport manager(
      output arvalid,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arcache,
      output arprot,
      input arready,
      input rvalid,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      output rready,
      output awvalid,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awcache,
      output awprot,
      input awready,
      output wvalid,
      output wdata,
      output wstrb,
      output wlast,
      input wready,
      input bvalid,
      input bid,
      input bresp,
      output bready
  );

  modport subordinate(
      input arvalid,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arcache,
      input arprot,
      output arready,
      output rvalid,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      input rready,
      input awvalid,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      output awready,
      input wvalid,
      input wdata,
      input wstrb,
      input wlast,
      output wready,
      output bvalid,
      output bid,
      output bresp,
      input bready
  );
endinterface
