module msw_ras
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ras_evt_t                   sbuf_evt,
    input  ras_evt_t                   dma_evt,
    input  ras_evt_t                   sched_evt,
    input  ras_evt_t   [NUM_CORES-1:0] store_evt,
    input  ras_evt_t   [NUM_CORES-1:0] ring_evt,
    // pairs past the build's cores are never down
    /* verilator lint_off UNUSEDSIGNAL */
    input  core_mask_t                 link_down,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_CORES-1:0] job_start,
    output ras_sts_t                   sts
);

  localparam int SOURCES = 3 + 2 * NUM_CORES;
  localparam int SOURCE_COUNT_W = $clog2(SOURCES + 1);
  localparam int LOG_DEPTH = 16;
  localparam int LOG_W = 64;
  localparam int CORE_CORR_W = 16;
  localparam int BATCH_DEPTH = 8;

  ras_evt_t [  SOURCES-1:0] source_evt;
  ras_evt_t                 sbuf_once;
  ras_evt_t                 dma_q;
  ras_evt_t                 sched_q;
  ras_evt_t [NUM_CORES-1:0] store_once;
  ras_evt_t [NUM_CORES-1:0] ring_q;
  logic     [NUM_CORES-1:0] job_start_q;

  // repeated corrected locations of a job run are dropped, and the other
  // sources wait one cycle with them to keep one order
  msw_ras_repeat #(
      .NUM_CORES(NUM_CORES)
  ) u_sbuf_repeat (
      .clk      (clk),
      .rst_n    (rst_n),
      .run_start(job_start),
      .evt_in   (sbuf_evt),
      .evt_out  (sbuf_once)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_store_repeat
    msw_ras_repeat #(
        .NUM_CORES(NUM_CORES)
    ) u_store_repeat (
        .clk      (clk),
        .rst_n    (rst_n),
        .run_start(job_start),
        .evt_in   (store_evt[core]),
        .evt_out  (store_once[core])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_q <= '0;
      sched_q <= '0;
      job_start_q <= '0;
    end else begin
      dma_q <= dma_evt;
      sched_q <= sched_evt;
      job_start_q <= job_start;
    end
  end

  // link pairs, and ring events with repeated link failures dropped
  logic [NUM_CORES-1:0] pair_down;
  logic [NUM_CORES-1:0] pair_dead;

  msw_ras_link #(
      .NUM_CORES(NUM_CORES)
  ) u_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_down (link_down[NUM_CORES-1:0]),
      .link_clear(cfg.link_clear[NUM_CORES-1:0]),
      .ring_evt  (ring_evt),
      .ring_once (ring_q),
      .pair_down (pair_down),
      .pair_dead (pair_dead)
  );

  assign source_evt = {ring_q, store_once, sched_q, dma_q, sbuf_once};

  // event capture
  logic     [SOURCES-1:0] pending_valid;
  ras_evt_t [SOURCES-1:0] pending;
  logic     [SOURCES-1:0] arrived;
  logic     [SOURCES-1:0] accepted;
  logic     [SOURCES-1:0] drain;
  logic                   lost;
  logic     [       31:0] cycle_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_stamp <= '0;
    else cycle_stamp <= cycle_stamp + 1'b1;
  end

  // events of one cycle form a batch, and batches are logged in arrival order,
  // so the log stays oldest first although each source holds only one event.
  logic                             batch_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BATCH_DEPTH+1)-1:0] batch_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             batch_valid;
  logic [             SOURCES+31:0] batch_head;
  logic                             batch_load;
  logic [              SOURCES-1:0] current;
  logic [                     31:0] current_stamp;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_arrive
    assign arrived[source] = source_evt[source].valid;
  end

  assign accepted = batch_ready ? (arrived & (~pending_valid | drain)) : '0;
  assign lost = |(arrived & ~accepted);

  msw_fifo #(
      .WIDTH(SOURCES + 32),
      .DEPTH(BATCH_DEPTH)
  ) u_batch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|accepted),
      .in_ready (batch_ready),
      .in_data  ({accepted, cycle_stamp}),
      .out_valid(batch_valid),
      .out_ready(batch_load),
      .out_data (batch_head),
      .level    (batch_level)
  );

  assign drain = current & (~current + 1'b1);
  assign batch_load = batch_valid && ((current & ~drain) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
      current_stamp <= '0;
    end else if (batch_load) begin
      current <= batch_head[SOURCES+31:32];
      current_stamp <= batch_head[31:0];
    end else begin
      current <= current & ~drain;
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : gen_pending
    always_ff @(posedge clk) begin
      if (!rst_n) pending_valid[source] <= 1'b0;
      else if (accepted[source]) pending_valid[source] <= 1'b1;
      else if (drain[source]) pending_valid[source] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (accepted[source]) pending[source] <= source_evt[source];
    end
  end

  // error log
  ras_evt_t                           chosen;
  logic                               taken;
  logic     [              LOG_W-1:0] log_entry;
  logic                               log_ready;
  logic                               log_valid;
  logic     [              LOG_W-1:0] log_head;
  logic     [$clog2(LOG_DEPTH+1)-1:0] log_level;
  logic                               log_overflow;

  always_comb begin
    chosen = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (drain[source]) chosen = chosen | pending[source];
    end
  end

  assign taken = |drain;
  assign log_entry = {current_stamp, chosen.info, 4'd0, chosen.core, chosen.source, chosen.kind};

  msw_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (taken),
      .in_ready (log_ready),
      .in_data  (log_entry),
      .out_valid(log_valid),
      .out_ready(cfg.ras_log_pop),
      .out_data (log_head),
      .level    (log_level)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) log_overflow <= 1'b0;
    else if ((taken && !log_ready) || lost) log_overflow <= 1'b1;
    else if (cfg.ras_log_pop) log_overflow <= 1'b0;
  end

  // global counters
  logic [       SOURCES-1:0] corr_hit;
  logic [       SOURCES-1:0] uncorr_hit;
  logic [SOURCE_COUNT_W-1:0] corr_step;
  logic [SOURCE_COUNT_W-1:0] uncorr_step;
  logic [              31:0] corr_count;
  logic [              31:0] uncorr_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_hit   <= '0;
      uncorr_hit <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        corr_hit[source] <= source_evt[source].valid && (source_evt[source].kind == RAS_CORRECTED);
        uncorr_hit[source] <= source_evt[source].valid && (source_evt[source].kind == RAS_UNCORRECTED);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_step   <= '0;
      uncorr_step <= '0;
    end else begin
      corr_step   <= SOURCE_COUNT_W'($countones(corr_hit));
      uncorr_step <= SOURCE_COUNT_W'($countones(uncorr_hit));
    end
  end

  function automatic logic [31:0] saturating_add(input logic [31:0] count,
                                                 input logic [SOURCE_COUNT_W-1:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // a clear restarts the count from the events of the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_count   <= '0;
      uncorr_count <= '0;
    end else begin
      corr_count   <= saturating_add(cfg.ras_corr_clear ? '0 : corr_count, corr_step);
      uncorr_count <= saturating_add(cfg.ras_uncorr_clear ? '0 : uncorr_count, uncorr_step);
    end
  end

  // per-core isolation requests
  logic [NUM_CORES-1:0] isolate;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    logic [CORE_CORR_W-1:0] corr_core;
    logic [            1:0] uncorr_core;
    logic                   uncorr_in_job;
    logic                   corr_event;
    logic                   uncorr_event;

    assign corr_event   = store_once[core].valid && (store_once[core].kind == RAS_CORRECTED);
    assign uncorr_event = store_once[core].valid && (store_once[core].kind == RAS_UNCORRECTED);

    always_ff @(posedge clk) begin
      if (!rst_n || cfg.ras_corr_clear) corr_core <= '0;
      else if (corr_event && (corr_core != '1)) corr_core <= corr_core + 1'b1;
    end

    // one upset is read many times by a walk, so a job run counts once; the retry
    // rewrites the store, and only a failure in a second run isolates the core
    always_ff @(posedge clk) begin
      if (!rst_n || job_start_q[core]) uncorr_in_job <= 1'b0;
      else if (uncorr_event) uncorr_in_job <= 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || cfg.ras_uncorr_clear) uncorr_core <= '0;
      else if (uncorr_event && !uncorr_in_job && (uncorr_core != 2'd2))
        uncorr_core <= uncorr_core + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) isolate[core] <= 1'b0;
      else isolate[core] <= (uncorr_core == 2'd2) || (corr_core > cfg.ras_corr_thresh);
    end
  end

  // status out
  always_comb begin
    sts = '0;
    sts.corr_count = corr_count;
    sts.uncorr_count = uncorr_count;
    sts.log_count = 5'(log_level);
    sts.log_overflow = log_overflow;
    sts.log_head = log_valid ? log_head : '0;
    sts.event_pulse = taken;
    sts.isolate_request = core_mask_t'(isolate);
    sts.link_down = core_mask_t'(pair_down);
    sts.link_dead = core_mask_t'(pair_dead);
  end

endmodule
