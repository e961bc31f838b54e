`timescale 1ns / 1ps

module tb_reset_x;
  import msw_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // register port, idle
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // memory port, idle
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b1;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_rid = '0;
  logic [AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b1;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b1;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;

  logic irq;

  msw_top u_top (.*);

  always #1.389 clk = ~clk;

  logic [10:0] control;
  assign control = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                    m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq};

  int unknown_cycles = 0;

  initial begin
    #0.1 $display("control outputs before the first clock: %b", control);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // every handshake and the interrupt known from the first cycle out of reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) $display("unknown control outputs %b at %0t", control, $time);
      end
    end

    if (unknown_cycles != 0) $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, IDLE_CYCLES);
    else $display("PASS: control outputs known for %0d cycles after reset", IDLE_CYCLES);
    $finish;
  end
endmodule
