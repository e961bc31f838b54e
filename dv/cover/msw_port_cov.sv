module msw_port_cov
  import msw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_arvalid,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast
);

  logic                in_reset;
  logic                burst_open;
  logic [AXI_ID_W-1:0] burst_id;
  logic [        12:0] burst_end;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // a read burst whose data is cut by another ID's beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
    end else if (m_axi_rvalid && m_axi_rready) begin
      burst_open <= !m_axi_rlast;
      burst_id   <= m_axi_rid;
    end
  end

  assign burst_end = 13'(m_axi_araddr[11:0]) + 13'((m_axi_arlen + 9'd1) * (AXI_DATA_W / 8));

  cov_register_after_reset: cover property (@(posedge clk)
    rst_n && in_reset && (s_axil_awvalid || s_axil_arvalid));
  cov_read_interleaved: cover property (@(posedge clk)
    rst_n && burst_open && m_axi_rvalid && m_axi_rready && m_axi_rid != burst_id);
  cov_read_burst_4k_end: cover property (@(posedge clk)
    rst_n && m_axi_arvalid && m_axi_arready && burst_end == 13'h1000);

endmodule

bind msw_top msw_port_cov u_port_cov (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast)
);

module msw_ras_cov
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input ras_evt_t                  sbuf_evt,
    input ras_evt_t  [NUM_CORES-1:0] store_evt
);

  logic store_uncorrected;
  always_comb begin
    store_uncorrected = 1'b0;
    for (int c = 0; c < NUM_CORES; c++)
      if (store_evt[c].valid && store_evt[c].kind == RAS_UNCORRECTED) store_uncorrected = 1'b1;
  end

  cov_sbuf_corrected: cover property (@(posedge clk)
    rst_n && sbuf_evt.valid && sbuf_evt.kind == RAS_CORRECTED);
  cov_sbuf_uncorrected: cover property (@(posedge clk)
    rst_n && sbuf_evt.valid && sbuf_evt.kind == RAS_UNCORRECTED);
  cov_store_uncorrected: cover property (@(posedge clk) rst_n && store_uncorrected);

endmodule

bind msw_ras msw_ras_cov #(
    .NUM_CORES(NUM_CORES)
) u_ras_cov (
    .clk(clk),
    .rst_n(rst_n),
    .sbuf_evt(sbuf_evt),
    .store_evt(store_evt)
);

module msw_dq_cov (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] dq_size_log2,
    input logic [15:0] dq_head
);

  logic [15:0] head_before;
  logic [15:0] ring_mask;

  always_ff @(posedge clk) head_before <= dq_head;
  assign ring_mask = 16'((17'd1 << dq_size_log2) - 1'b1);

  cov_descriptor_ring_wrap: cover property (@(posedge clk)
    rst_n && dq_head != head_before && dq_head != '0 && (dq_head & ring_mask) == '0);

endmodule

bind msw_dma_desc msw_dq_cov u_dq_cov (
    .clk(clk),
    .rst_n(rst_n),
    .dq_size_log2(dq_size_log2),
    .dq_head(dq_head)
);
