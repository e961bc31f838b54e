module msw_host_if_chk
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              awready,
    input logic              wready,
    input logic              bvalid,
    input logic              bready,
    input logic       [ 1:0] bresp,
    input logic              arready,
    input logic              rvalid,
    input logic              rready,
    input logic       [31:0] rdata,
    input logic       [ 1:0] rresp,
    input logic       [ 4:0] irq_status,
    input logic       [ 4:0] irq_enable,
    input logic       [ 4:0] irq_set,
    input logic              irq,
    input core_mask_t        link_clear
);



  closed_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !awready && !wready && !arready
      && !bvalid && !rvalid)
  else $error("%m: register port open in reset");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) (bvalid && !bready) |=> bvalid)
  else $error("%m: BVALID dropped before BREADY");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rvalid && !rready) |=> rvalid && $stable(
      rdata
  ))
  else $error("%m: read data not held");

  write_okay :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00)
  else $error("%m: write response not OKAY");

  read_okay :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00)
  else $error("%m: read response not OKAY");

  one_write :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !awready && !wready)
  else $error("%m: second write accepted while a response is pending");

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !arready)
  else $error("%m: second read accepted while data is pending");

  irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("%m: irq does not follow status and enable");

  set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_set != '0) |=> ((irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  )))
  else $error("%m: hardware set lost");

  link_clear_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) (link_clear >> NUM_CORES) == '0)
  else $error("%m: link clear for a pair outside the build");

  link_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (link_clear != '0) |=> (link_clear == '0))
  else $error("%m: link clear held past one cycle");

endmodule

bind msw_host_if msw_host_if_chk #(
    .NUM_CORES(NUM_CORES)
) u_host_if_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .awready   (axil.awready),
    .wready    (axil.wready),
    .bvalid    (axil.bvalid),
    .bready    (axil.bready),
    .bresp     (axil.bresp),
    .arready   (axil.arready),
    .rvalid    (axil.rvalid),
    .rready    (axil.rready),
    .rdata     (axil.rdata),
    .rresp     (axil.rresp),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq_set   (irq_set),
    .irq       (irq),
    .link_clear(cfg.link_clear)
);
