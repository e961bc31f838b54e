module msw_top
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES_PER_CORE = 64,
    parameter int TB_STORE_KIB = 128
) (
    input logic clk,
    input logic rst_n,

    // register port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // memory port
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    output logic irq
);

  localparam int CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  msw_axil_if axil ();
  msw_axi_if axi ();

  host_cfg_t  cfg;
  sched_sts_t sched_sts;
  sched_sts_t sched_sts_host;
  dma_sts_t   dma_sts;
  ras_sts_t   ras_sts;

  msw_desc_if desc ();
  msw_dma_job_if dma_job ();
  msw_job_if job[NUM_CORES] ();
  msw_fill_if fill[NUM_CORES] ();
  msw_sbuf_rd_if core_rd[NUM_CORES] ();
  msw_sbuf_wr_if core_wr[NUM_CORES] ();
  msw_sbuf_rd_if dma_rd ();
  msw_sbuf_wr_if dma_wr ();

  logic                                              slot_clear_valid;
  slot_t                                             slot_clear;
  spill_count_t                                      spill_commit     [NUM_CORES];
  spill_count_t                                      core_spill_commit[NUM_CORES];

  ras_evt_t                                          sbuf_ras;
  ras_evt_t                                          dma_ras;
  ras_evt_t                                          sched_ras;
  ras_evt_t     [NUM_CORES-1:0]                      store_ras;
  ras_evt_t     [NUM_CORES-1:0]                      ring_ras;
  logic         [NUM_CORES-1:0][PERF_PE_COUNT_W-1:0] perf_cells;
  logic         [NUM_CORES-1:0][PERF_PE_COUNT_W-1:0] perf_active;

  logic         [NUM_CORES-1:0]                      job_start;
  logic         [NUM_CORES-1:0][                1:0] core_link_down;
  logic         [NUM_CORES-1:0]                      pair_down;

  // ring links, nets so that a testbench can force them by these names
  wire flit_t                                        ring_cw          [NUM_CORES];
  wire flit_t                                        ring_ccw         [NUM_CORES];

  // register port
  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.awaddr = s_axil_awaddr;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign s_axil_bvalid = axil.bvalid;
  assign axil.bready = s_axil_bready;
  assign s_axil_bresp = axil.bresp;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign axil.araddr = s_axil_araddr;
  assign s_axil_rvalid = axil.rvalid;
  assign axil.rready = s_axil_rready;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;

  // memory port
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready = m_axi_arready;
  assign m_axi_arid = axi.arid;
  assign m_axi_araddr = axi.araddr;
  assign m_axi_arlen = axi.arlen;
  assign m_axi_arsize = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot = axi.arprot;
  assign axi.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi.rready;
  assign axi.rid = m_axi_rid;
  assign axi.rdata = m_axi_rdata;
  assign axi.rresp = m_axi_rresp;
  assign axi.rlast = m_axi_rlast;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready = m_axi_awready;
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot = axi.awprot;
  assign m_axi_wvalid = axi.wvalid;
  assign axi.wready = m_axi_wready;
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;
  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready;
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;

  // the subsystem is idle only once queued completions are published
  always_comb begin
    sched_sts_host = sched_sts;
    sched_sts_host.idle = sched_sts.idle && !dma_sts.busy;
  end

  msw_host_if #(
      .NUM_CORES(NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_host_if (
      .clk(clk),
      .rst_n(rst_n),
      .axil(axil),
      .cfg(cfg),
      .sched_sts(sched_sts_host),
      .dma_sts(dma_sts),
      .ras_sts(ras_sts),
      .perf_cells(perf_cells),
      .perf_active(perf_active),
      .irq(irq)
  );

  msw_sched #(
      .NUM_CORES(NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .sts(sched_sts),
      .desc(desc),
      .dma(dma_job),
      .job(job),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear(slot_clear),
      .isolate_request(ras_sts.isolate_request),
      .link_down(ras_sts.link_down),
      .link_dead(ras_sts.link_dead),
      .ras(sched_ras)
  );

  msw_dma #(
      .NUM_CORES(NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .axi(axi),
      .cfg(cfg),
      .sts(dma_sts),
      .desc(desc),
      .job(dma_job),
      .fill(fill),
      .sbuf_rd(dma_rd),
      .sbuf_wr(dma_wr),
      .ras(dma_ras)
  );

  msw_sbuf #(
      .NUM_CORES(NUM_CORES)
  ) u_sbuf (
      .clk(clk),
      .rst_n(rst_n),
      .core_rd(core_rd),
      .core_wr(core_wr),
      .dma_rd(dma_rd),
      .dma_wr(dma_wr),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear(slot_clear),
      .spill_commit(spill_commit),
      .ras(sbuf_ras)
  );

  msw_ras #(
      .NUM_CORES(NUM_CORES)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .sbuf_evt(sbuf_ras),
      .dma_evt(dma_ras),
      .sched_evt(sched_ras),
      .store_evt(store_ras),
      .ring_evt(ring_ras),
      .link_down(core_mask_t'(pair_down)),
      .job_start(job_start),
      .sts(ras_sts)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    localparam int NEXT = (core + 1) % NUM_CORES;
    localparam int PREV = (core + NUM_CORES - 1) % NUM_CORES;

    assign job_start[core] = job[core].start;

    // pair k is down when either of its ends is
    assign pair_down[core] = core_link_down[core][LINK_DIR_CW] | core_link_down[NEXT][LINK_DIR_CCW];

    // commit count of the core's group slot; a count only grows within a job,
    // so one cycle of delay is safe
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        core_spill_commit[core] <= '0;
      end else begin
        core_spill_commit[core] <= spill_commit[CORE_INDEX_W'(job[core].ctx.slot)];
      end
    end

    msw_core #(
        .NUM_CORES(NUM_CORES),
        .PES_PER_CORE(PES_PER_CORE),
        .TB_STORE_KIB(TB_STORE_KIB),
        .CORE_INDEX(core)
    ) u_core (
        .clk(clk),
        .rst_n(rst_n),
        .job(job[core]),
        .fill(fill[core]),
        .sbuf_rd(core_rd[core]),
        .sbuf_wr(core_wr[core]),
        .spill_commit(core_spill_commit[core]),
        .cw_in(ring_cw[PREV]),
        .ccw_in(ring_ccw[NEXT]),
        .cw_out(ring_cw[core]),
        .ccw_out(ring_ccw[core]),
        .ras_store(store_ras[core]),
        .ras_ring(ring_ras[core]),
        .link_down(core_link_down[core]),
        .perf_cells(perf_cells[core]),
        .perf_active(perf_active[core])
    );
  end

endmodule
