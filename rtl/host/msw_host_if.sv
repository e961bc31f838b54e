module msw_host_if
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES_PER_CORE = 64,
    parameter int TB_STORE_KIB = 128
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
           msw_axil_if.subordinate                                      axil,
    output host_cfg_t                                                   cfg,
    input  sched_sts_t                                                  sched_sts,
    input  dma_sts_t                                                    dma_sts,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ras_sts_t                                                    ras_sts,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [NUM_CORES-1:0][PERF_PE_COUNT_W-1:0] perf_cells,
    input  logic                   [NUM_CORES-1:0][PERF_PE_COUNT_W-1:0] perf_active,
    output logic                                                        irq
);

  localparam int WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int PERF_SUM_W = PERF_PE_COUNT_W + ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1);
  localparam int IRQ_W = 5;

  typedef enum logic [WORD_ADDR_W-1:0] {
    REG_ID              = WORD_ADDR_W'('h000 >> 2),
    REG_VERSION         = WORD_ADDR_W'('h004 >> 2),
    REG_BUILD           = WORD_ADDR_W'('h008 >> 2),
    REG_CTRL            = WORD_ADDR_W'('h010 >> 2),
    REG_STATUS          = WORD_ADDR_W'('h014 >> 2),
    REG_ABORT           = WORD_ADDR_W'('h018 >> 2),
    REG_ABORT_ALL       = WORD_ADDR_W'('h01C >> 2),
    REG_DQ_BASE_LO      = WORD_ADDR_W'('h020 >> 2),
    REG_DQ_BASE_HI      = WORD_ADDR_W'('h024 >> 2),
    REG_DQ_SIZE_LOG2    = WORD_ADDR_W'('h028 >> 2),
    REG_DQ_TAIL         = WORD_ADDR_W'('h02C >> 2),
    REG_DQ_HEAD         = WORD_ADDR_W'('h030 >> 2),
    REG_DQ_ERROR        = WORD_ADDR_W'('h034 >> 2),
    REG_CQ_BASE_LO      = WORD_ADDR_W'('h040 >> 2),
    REG_CQ_BASE_HI      = WORD_ADDR_W'('h044 >> 2),
    REG_CQ_SIZE_LOG2    = WORD_ADDR_W'('h048 >> 2),
    REG_CQ_HEAD         = WORD_ADDR_W'('h04C >> 2),
    REG_CQ_TAIL         = WORD_ADDR_W'('h050 >> 2),
    REG_CQ_ERROR        = WORD_ADDR_W'('h054 >> 2),
    REG_IRQ_ENABLE      = WORD_ADDR_W'('h060 >> 2),
    REG_IRQ_STATUS      = WORD_ADDR_W'('h064 >> 2),
    REG_WDOG_SCALE      = WORD_ADDR_W'('h070 >> 2),
    REG_WDOG_LATENCY    = WORD_ADDR_W'('h074 >> 2),
    REG_RAS_CORR        = WORD_ADDR_W'('h080 >> 2),
    REG_RAS_UNCORR      = WORD_ADDR_W'('h084 >> 2),
    REG_RAS_CORR_THRESH = WORD_ADDR_W'('h088 >> 2),
    REG_RAS_ISOLATE     = WORD_ADDR_W'('h08C >> 2),
    REG_RAS_ISOLATED    = WORD_ADDR_W'('h090 >> 2),
    REG_RAS_LOG_COUNT   = WORD_ADDR_W'('h094 >> 2),
    REG_RAS_LOG_POP     = WORD_ADDR_W'('h098 >> 2),
    REG_RAS_LOG_W0      = WORD_ADDR_W'('h0A0 >> 2),
    REG_RAS_LOG_W1      = WORD_ADDR_W'('h0A4 >> 2),
    REG_RAS_LINK_DOWN   = WORD_ADDR_W'('h0B0 >> 2),
    REG_RAS_LINK_DEAD   = WORD_ADDR_W'('h0B4 >> 2),
    REG_RAS_LINK_CLEAR  = WORD_ADDR_W'('h0B8 >> 2),
    REG_PERF_CTRL       = WORD_ADDR_W'('h0C0 >> 2),
    REG_PERF_CYCLES_LO  = WORD_ADDR_W'('h0C4 >> 2),
    REG_PERF_CYCLES_HI  = WORD_ADDR_W'('h0C8 >> 2),
    REG_PERF_CELLS_LO   = WORD_ADDR_W'('h0CC >> 2),
    REG_PERF_CELLS_HI   = WORD_ADDR_W'('h0D0 >> 2),
    REG_PERF_ACTIVE_LO  = WORD_ADDR_W'('h0D4 >> 2),
    REG_PERF_ACTIVE_HI  = WORD_ADDR_W'('h0D8 >> 2),
    REG_PERF_JOBS       = WORD_ADDR_W'('h0DC >> 2)
  } reg_e;

  typedef enum int {
    IRQ_COMPLETION = 0,
    IRQ_DQ_ERROR   = 1,
    IRQ_CQ_ERROR   = 2,
    IRQ_RAS        = 3,
    IRQ_DRAIN_DONE = 4
  } irq_bit_e;

  // write channel
  logic                   aw_held;
  logic [WORD_ADDR_W-1:0] write_addr;
  logic                   w_held;
  logic [           31:0] write_data;
  logic [            3:0] write_strb;
  logic                   b_valid;
  logic                   write_fire;
  logic [           31:0] write_mask;
  logic                   write_any;

  assign axil.awready = rst_n && !aw_held && !b_valid;
  assign axil.wready  = rst_n && !w_held && !b_valid;
  assign axil.bvalid  = b_valid;
  assign axil.bresp   = AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) aw_held <= 1'b1;
      if (axil.wvalid && axil.wready) w_held <= 1'b1;
      if (write_fire) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        b_valid <= 1'b1;
      end else if (axil.bready) begin
        b_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.awvalid && axil.awready) write_addr <= axil.awaddr[AXIL_ADDR_W-1:2];
    if (axil.wvalid && axil.wready) begin
      write_data <= axil.wdata;
      write_strb <= axil.wstrb;
    end
  end

  // the register write takes effect on the edge that raises BVALID.
  assign write_fire = aw_held && w_held;
  assign write_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };
  assign write_any = write_fire && (write_strb != '0);


  function automatic logic [31:0] merge(input logic [31:0] old_value);
    return (old_value & ~write_mask) | (write_data & write_mask);
  endfunction

  // read-write fields
  logic                 ctrl_enable;
  logic                 ctrl_drain;
  logic [         63:6] dq_base;
  logic [          4:0] dq_size_log2;
  logic [         15:0] dq_tail;
  logic [         63:5] cq_base;
  logic [          4:0] cq_size_log2;
  logic [         15:0] cq_head;
  logic [    IRQ_W-1:0] irq_enable;
  logic [    IRQ_W-1:0] irq_status;
  logic [          2:0] wdog_scale;
  logic [         15:0] wdog_latency;
  logic [         15:0] ras_corr_thresh;
  logic [NUM_CORES-1:0] ras_isolate;
  logic                 perf_freeze;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_drain <= 1'b0;
      dq_base <= '0;
      dq_size_log2 <= '0;
      dq_tail <= '0;
      cq_base <= '0;
      cq_size_log2 <= '0;
      cq_head <= '0;
      irq_enable <= '0;
      wdog_scale <= 3'd2;
      wdog_latency <= 16'd512;
      ras_corr_thresh <= 16'hFFFF;
      ras_isolate <= '0;
      perf_freeze <= 1'b0;
    end else begin
      if ((write_fire && (write_addr == REG_CTRL)))
        {ctrl_drain, ctrl_enable} <= 2'(merge({30'd0, ctrl_drain, ctrl_enable}));
      if ((write_fire && (write_addr == REG_DQ_BASE_LO)))
        dq_base[31:6] <= 26'(merge({dq_base[31:6], 6'd0}) >> 6);
      if ((write_fire && (write_addr == REG_DQ_BASE_HI))) dq_base[63:32] <= merge(dq_base[63:32]);
      if ((write_fire && (write_addr == REG_DQ_SIZE_LOG2)))
        dq_size_log2 <= 5'(merge({27'd0, dq_size_log2}));
      if ((write_fire && (write_addr == REG_DQ_TAIL))) dq_tail <= 16'(merge({16'd0, dq_tail}));
      if ((write_fire && (write_addr == REG_CQ_BASE_LO)))
        cq_base[31:5] <= 27'(merge({cq_base[31:5], 5'd0}) >> 5);
      if ((write_fire && (write_addr == REG_CQ_BASE_HI))) cq_base[63:32] <= merge(cq_base[63:32]);
      if ((write_fire && (write_addr == REG_CQ_SIZE_LOG2)))
        cq_size_log2 <= 5'(merge({27'd0, cq_size_log2}));
      if ((write_fire && (write_addr == REG_CQ_HEAD))) cq_head <= 16'(merge({16'd0, cq_head}));
      if ((write_fire && (write_addr == REG_IRQ_ENABLE)))
        irq_enable <= IRQ_W'(merge({27'd0, irq_enable}));
      if ((write_fire && (write_addr == REG_WDOG_SCALE)))
        wdog_scale <= 3'(merge({29'd0, wdog_scale}));
      if ((write_fire && (write_addr == REG_WDOG_LATENCY)))
        wdog_latency <= 16'(merge({16'd0, wdog_latency}));
      if ((write_fire && (write_addr == REG_RAS_CORR_THRESH)))
        ras_corr_thresh <= 16'(merge({16'd0, ras_corr_thresh}));
      if ((write_fire && (write_addr == REG_RAS_ISOLATE)))
        ras_isolate <= NUM_CORES'(merge(32'(ras_isolate)));
      if ((write_fire && (write_addr == REG_PERF_CTRL)))
        perf_freeze <= 1'(merge({31'd0, perf_freeze}));
    end
  end

  // command pulses
  logic              abort_pulse;
  logic       [31:0] abort_tag;
  logic              abort_all_pulse;
  logic              dq_clear_pulse;
  logic              cq_clear_pulse;
  logic              corr_clear_pulse;
  logic              uncorr_clear_pulse;
  logic              log_pop_pulse;
  logic              perf_clear_pulse;
  core_mask_t        link_clear_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pulse <= 1'b0;
      abort_tag <= '0;
      abort_all_pulse <= 1'b0;
      dq_clear_pulse <= 1'b0;
      cq_clear_pulse <= 1'b0;
      corr_clear_pulse <= 1'b0;
      uncorr_clear_pulse <= 1'b0;
      log_pop_pulse <= 1'b0;
      perf_clear_pulse <= 1'b0;
      link_clear_pulse <= '0;
    end else begin
      abort_pulse <= write_any && (write_addr == REG_ABORT);
      if (write_any && (write_addr == REG_ABORT)) abort_tag <= write_data & write_mask;
      abort_all_pulse <= (write_fire && (write_addr == REG_ABORT_ALL)) && write_strb[0] && write_data[0];
      dq_clear_pulse <= (write_fire && (write_addr == REG_DQ_ERROR)) && write_strb[0] && write_data[0];
      cq_clear_pulse <= (write_fire && (write_addr == REG_CQ_ERROR)) && write_strb[0] && write_data[0];
      corr_clear_pulse <= write_any && (write_addr == REG_RAS_CORR);
      uncorr_clear_pulse <= write_any && (write_addr == REG_RAS_UNCORR);
      log_pop_pulse <= write_any && (write_addr == REG_RAS_LOG_POP);
      perf_clear_pulse <= (write_fire && (write_addr == REG_PERF_CTRL)) && write_strb[0] && write_data[1];
      link_clear_pulse <= (write_fire && (write_addr == REG_RAS_LINK_CLEAR))
          ? core_mask_t'(NUM_CORES'(write_data & write_mask)) : '0;
    end
  end

  // interrupt sources
  logic             dq_error_seen;
  logic             cq_error_seen;
  logic             drain_waiting;
  logic             drain_finished;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  // the scheduler reports the drain done once its last completion entry is queued,
  // so the interrupt also waits for the DMA to finish writing it.
  assign drain_finished = (drain_waiting || sched_sts.drain_done) && !dma_sts.busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dq_error_seen <= 1'b0;
      cq_error_seen <= 1'b0;
      drain_waiting <= 1'b0;
    end else begin
      dq_error_seen <= dma_sts.dq_error;
      cq_error_seen <= dma_sts.cq_error;
      if (drain_finished || !ctrl_drain) drain_waiting <= 1'b0;
      else if (sched_sts.drain_done) drain_waiting <= 1'b1;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMPLETION] = dma_sts.cpl_published;
    irq_set[IRQ_DQ_ERROR] = dma_sts.dq_error && !dq_error_seen;
    irq_set[IRQ_CQ_ERROR] = dma_sts.cq_error && !cq_error_seen;
    irq_set[IRQ_RAS] = ras_sts.event_pulse;
    irq_set[IRQ_DRAIN_DONE] = drain_finished && ctrl_drain;
  end

  assign irq_clear = (write_fire && (write_addr == REG_IRQ_STATUS)) ? (write_data[IRQ_W-1:0] & write_mask[IRQ_W-1:0]) : '0;

  // a hardware set wins over a host clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // performance counters
  logic [PERF_SUM_W-1:0] cells_sum;
  logic [PERF_SUM_W-1:0] active_sum;
  logic [          31:0] cycles_lo;
  logic [          31:0] cycles_hi;
  logic [          31:0] cells_lo;
  logic [          31:0] cells_hi;
  logic [          31:0] active_lo;
  logic [          31:0] active_hi;
  logic [          31:0] jobs_count;

  msw_host_sum #(
      .COUNT(NUM_CORES),
      .WIDTH(PERF_PE_COUNT_W)
  ) u_cells_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .value(perf_cells),
      .sum  (cells_sum)
  );

  msw_host_sum #(
      .COUNT(NUM_CORES),
      .WIDTH(PERF_PE_COUNT_W)
  ) u_active_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .value(perf_active),
      .sum  (active_sum)
  );

  msw_host_counter #(
      .STEP_W(1)
  ) u_cycles (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (perf_clear_pulse),
      .freeze  (perf_freeze),
      .step    (sched_sts.job_running),
      .value_lo(cycles_lo),
      .value_hi(cycles_hi)
  );

  msw_host_counter #(
      .STEP_W(PERF_SUM_W)
  ) u_cells (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (perf_clear_pulse),
      .freeze  (perf_freeze),
      .step    (cells_sum),
      .value_lo(cells_lo),
      .value_hi(cells_hi)
  );

  msw_host_counter #(
      .STEP_W(PERF_SUM_W)
  ) u_active (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (perf_clear_pulse),
      .freeze  (perf_freeze),
      .step    (active_sum),
      .value_lo(active_lo),
      .value_hi(active_hi)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || perf_clear_pulse) jobs_count <= '0;
    else if (!perf_freeze && sched_sts.job_completed) jobs_count <= jobs_count + 1'b1;
  end

  // read channel
  logic                   r_valid;
  logic [           31:0] read_data;
  logic [           31:0] read_value;
  logic [WORD_ADDR_W-1:0] read_addr;
  logic                   read_fire;
  logic [           31:0] cycles_hi_latch;
  logic [           31:0] cells_hi_latch;
  logic [           31:0] active_hi_latch;
  logic                   idle;

  assign axil.arready = rst_n && !r_valid;
  assign axil.rvalid = r_valid;
  assign axil.rdata = read_data;
  assign axil.rresp = AXI_RESP_OKAY;

  assign read_addr = axil.araddr[AXIL_ADDR_W-1:2];
  assign read_fire = axil.arvalid && axil.arready;
  assign idle = sched_sts.idle && !dma_sts.busy;

  always_comb begin
    read_value = '0;
    case (read_addr)
      REG_ID: read_value = MSW_ID;
      REG_VERSION: read_value = MSW_VERSION;
      REG_BUILD: read_value = {8'd0, 8'(TB_STORE_KIB), 8'(PES_PER_CORE), 8'(NUM_CORES)};
      REG_CTRL: read_value = {30'd0, ctrl_drain, ctrl_enable};
      REG_STATUS:
      read_value = {28'd0, dma_sts.cq_error, dma_sts.dq_error, sched_sts.draining, idle};
      REG_DQ_BASE_LO: read_value = {dq_base[31:6], 6'd0};
      REG_DQ_BASE_HI: read_value = dq_base[63:32];
      REG_DQ_SIZE_LOG2: read_value = 32'(dq_size_log2);
      REG_DQ_TAIL: read_value = 32'(dq_tail);
      REG_DQ_HEAD: read_value = 32'(dma_sts.dq_head);
      REG_DQ_ERROR: begin
        read_value = {dma_sts.dq_error_index, 13'd0, dma_sts.dq_error_resp, dma_sts.dq_error};
      end
      REG_CQ_BASE_LO: read_value = {cq_base[31:5], 5'd0};
      REG_CQ_BASE_HI: read_value = cq_base[63:32];
      REG_CQ_SIZE_LOG2: read_value = 32'(cq_size_log2);
      REG_CQ_HEAD: read_value = 32'(cq_head);
      REG_CQ_TAIL: read_value = 32'(dma_sts.cq_tail);
      REG_CQ_ERROR: begin
        read_value = {dma_sts.cq_error_index, 13'd0, dma_sts.cq_error_resp, dma_sts.cq_error};
      end
      REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      REG_IRQ_STATUS: read_value = 32'(irq_status);
      REG_WDOG_SCALE: read_value = 32'(wdog_scale);
      REG_WDOG_LATENCY: read_value = 32'(wdog_latency);
      REG_RAS_CORR: read_value = ras_sts.corr_count;
      REG_RAS_UNCORR: read_value = ras_sts.uncorr_count;
      REG_RAS_CORR_THRESH: read_value = 32'(ras_corr_thresh);
      REG_RAS_ISOLATE: read_value = 32'(ras_isolate);
      REG_RAS_ISOLATED: read_value = 32'(sched_sts.isolated[NUM_CORES-1:0]);
      REG_RAS_LOG_COUNT: read_value = {23'd0, ras_sts.log_overflow, 3'd0, ras_sts.log_count};
      REG_RAS_LOG_W0: read_value = ras_sts.log_head[31:0];
      REG_RAS_LOG_W1: read_value = ras_sts.log_head[63:32];
      REG_RAS_LINK_DOWN: read_value = 32'(ras_sts.link_down[NUM_CORES-1:0]);
      REG_RAS_LINK_DEAD: read_value = 32'(ras_sts.link_dead[NUM_CORES-1:0]);
      REG_PERF_CTRL: read_value = {31'd0, perf_freeze};
      REG_PERF_CYCLES_LO: read_value = cycles_lo;
      REG_PERF_CYCLES_HI: read_value = cycles_hi_latch;
      REG_PERF_CELLS_LO: read_value = cells_lo;
      REG_PERF_CELLS_HI: read_value = cells_hi_latch;
      REG_PERF_ACTIVE_LO: read_value = active_lo;
      REG_PERF_ACTIVE_HI: read_value = active_hi_latch;
      REG_PERF_JOBS: read_value = jobs_count;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      read_data <= '0;
      cycles_hi_latch <= '0;
      cells_hi_latch <= '0;
      active_hi_latch <= '0;
    end else begin
      if (read_fire) begin
        r_valid   <= 1'b1;
        read_data <= read_value;
      end else if (axil.rready) begin
        r_valid <= 1'b0;
      end
      if (read_fire && (read_addr == REG_PERF_CYCLES_LO)) cycles_hi_latch <= cycles_hi;
      if (read_fire && (read_addr == REG_PERF_CELLS_LO)) cells_hi_latch <= cells_hi;
      if (read_fire && (read_addr == REG_PERF_ACTIVE_LO)) active_hi_latch <= active_hi;
    end
  end

  // configuration out
  always_comb begin
    cfg = '0;
    cfg.enable = ctrl_enable;
    cfg.drain = ctrl_drain;
    cfg.abort_tag_valid = abort_pulse;
    cfg.abort_tag = abort_tag;
    cfg.abort_all = abort_all_pulse;
    cfg.dq_base = {dq_base, 6'd0};
    cfg.dq_size_log2 = dq_size_log2;
    cfg.dq_tail = dq_tail;
    cfg.dq_error_clear = dq_clear_pulse;
    cfg.cq_base = {cq_base, 5'd0};
    cfg.cq_size_log2 = cq_size_log2;
    cfg.cq_head = cq_head;
    cfg.cq_error_clear = cq_clear_pulse;
    cfg.wdog_scale = wdog_scale;
    cfg.wdog_latency = wdog_latency;
    cfg.ras_corr_clear = corr_clear_pulse;
    cfg.ras_uncorr_clear = uncorr_clear_pulse;
    cfg.ras_corr_thresh = ras_corr_thresh;
    cfg.ras_isolate = core_mask_t'(ras_isolate);
    cfg.ras_log_pop = log_pop_pulse;
    cfg.link_clear = link_clear_pulse;
  end

endmodule
