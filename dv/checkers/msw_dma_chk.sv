module msw_dma_chk
  import msw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic                  rlast,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid
);

  logic reset_seen;
  logic [AXI_READS_OUTSTANDING-1:0] read_open;
  logic [AXI_READS_OUTSTANDING-1:0] write_open;

  always_ff @(posedge clk) reset_seen <= !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= '0;
      write_open <= '0;
    end else begin
      for (int id = 0; id < AXI_READS_OUTSTANDING; id++) begin
        if (arvalid && arready && arid == AXI_ID_W'(id)) read_open[id] <= 1'b1;
        else if (rvalid && rready && rlast && rid == AXI_ID_W'(id)) read_open[id] <= 1'b0;
        if (awvalid && awready && awid == AXI_ID_W'(id)) write_open[id] <= 1'b1;
        else if (bvalid && bready && bid == AXI_ID_W'(id)) write_open[id] <= 1'b0;
      end
    end
  end

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && !arready) |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else $error("%m: read address changed before it was taken");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) (awvalid && !awready) |=> awvalid && $stable(
      {awid, awaddr}
  ))
  else $error("%m: write address changed before it was taken");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) (wvalid && !wready) |=> wvalid)
  else $error("%m: write data dropped before it was taken");

  quiet_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_seen) |-> !arvalid && !awvalid && !wvalid
      && !rready && !bready)
  else $error("%m: channel active in reset");

  read_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (13'(araddr[11:0]) + ((13'(arlen) + 13'd1) << 5)) <= 13'd4096)
  else $error("%m: read burst crosses a 4 KiB boundary");

  read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> !read_open[arid])
  else $error("%m: read id %0d reused while open", arid);

  write_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) (awvalid && awready) |-> !write_open[awid])
  else $error("%m: write id %0d reused while open", awid);

  return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (rvalid && rready) |-> read_open[rid])
  else $error("%m: read data on id %0d with no burst open", rid);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (bvalid && bready) |-> write_open[bid])
  else $error("%m: write response on id %0d with no write open", bid);

endmodule

bind msw_dma msw_dma_chk u_dma_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid   (axi.arid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen),
    .rvalid (axi.rvalid),
    .rready (axi.rready),
    .rid    (axi.rid),
    .rlast  (axi.rlast),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .awaddr (axi.awaddr),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid)
);
