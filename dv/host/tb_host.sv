module tb_host
  import msw_pkg::*;
#(
    parameter int NUM_CORES = 8,
    parameter int PES_PER_CORE = 16,
    parameter int TB_STORE_KIB = 32
);

  import msw_reg_map_pkg::*;

  localparam int TIMEOUT_CYCLES = 200000;

  logic  clk = 1'b0;
  logic  rst_n;
  int    errors = 0;
  string test_name;
  string report_name;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // units under test
  msw_axil_if axil ();
  msw_desc_if desc_bus ();
  msw_dma_job_if dma_bus ();
  msw_job_if job_bus[NUM_CORES] ();

  host_cfg_t                                       cfg;
  sched_sts_t                                      sched_sts;
  dma_sts_t                                        dma_sts;
  ras_sts_t                                        ras_sts;
  ras_evt_t                                        sched_ras;
  ras_evt_t                                        sbuf_evt;
  ras_evt_t                                        dma_evt;
  ras_evt_t   [NUM_CORES-1:0]                      store_evt;
  ras_evt_t   [NUM_CORES-1:0]                      ring_evt;
  logic       [NUM_CORES-1:0][PERF_PE_COUNT_W-1:0] perf_cells;
  logic       [NUM_CORES-1:0][PERF_PE_COUNT_W-1:0] perf_active;
  logic                                            slot_clear_valid;
  slot_t                                           slot_clear;
  logic                                            irq;

  msw_host_if #(
      .NUM_CORES   (NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_host (
      .clk        (clk),
      .rst_n      (rst_n),
      .axil       (axil),
      .cfg        (cfg),
      .sched_sts  (sched_sts),
      .dma_sts    (dma_sts),
      .ras_sts    (ras_sts),
      .perf_cells (perf_cells),
      .perf_active(perf_active),
      .irq        (irq)
  );

  msw_sched #(
      .NUM_CORES   (NUM_CORES),
      .PES_PER_CORE(PES_PER_CORE)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .sts             (sched_sts),
      .desc            (desc_bus),
      .dma             (dma_bus),
      .job             (job_bus),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear      (slot_clear),
      .isolate_request (ras_sts.isolate_request),
      .link_down       (ras_sts.link_down),
      .link_dead       (ras_sts.link_dead),
      .ras             (sched_ras)
  );

  // a test may mark a new job run of a core without dispatching one
  logic [NUM_CORES-1:0] test_run_start = '0;
  logic [NUM_CORES-1:0] ras_run_start;
  // link pairs as the ring stops would report them
  core_mask_t           pair_down = '0;

  msw_ras #(
      .NUM_CORES(NUM_CORES)
  ) u_ras (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .sbuf_evt (sbuf_evt),
      .dma_evt  (dma_evt),
      .sched_evt(sched_ras),
      .store_evt(store_evt),
      .ring_evt (ring_evt),
      .link_down(pair_down),
      .job_start(ras_run_start),
      .sts      (ras_sts)
  );

  task automatic fail(input string reason);
    errors++;
    $error("%s", reason);
  endtask

  // register access, driven on the falling edge
  msw_axil_host #(
      .READY_HELD(1)
  ) u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axil.awvalid),
      .awready(axil.awready),
      .awaddr (axil.awaddr),
      .wvalid (axil.wvalid),
      .wready (axil.wready),
      .wdata  (axil.wdata),
      .wstrb  (axil.wstrb),
      .bvalid (axil.bvalid),
      .bready (axil.bready),
      .bresp  (axil.bresp),
      .arvalid(axil.arvalid),
      .arready(axil.arready),
      .araddr (axil.araddr),
      .rvalid (axil.rvalid),
      .rready (axil.rready),
      .rdata  (axil.rdata),
      .rresp  (axil.rresp)
  );

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int aw_delay = 0,
                           input int w_delay = 0);
    @(negedge clk);
    u_axil.write(addr, data, strb, aw_delay, w_delay);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    u_axil.read(addr, data);
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) begin
      fail($sformatf("read 0x%03h %s: 0x%08h, expected 0x%08h", addr, what, value, expected));
    end
  endtask

  // per-core signals gathered into vectors
  logic      [NUM_CORES-1:0] core_start;
  logic      [NUM_CORES-1:0] core_abort;
  logic      [NUM_CORES-1:0] core_isolated;
  job_ctx_t  [NUM_CORES-1:0] core_ctx;
  logic      [NUM_CORES-1:0] core_busy;
  logic      [NUM_CORES-1:0] core_evt_valid;
  core_evt_t [NUM_CORES-1:0] core_evt;
  logic      [NUM_CORES-1:0] core_band_valid;
  band_off_t [NUM_CORES-1:0] core_band_lo;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core_port
    assign core_start[core] = job_bus[core].start;
    assign ras_run_start[core] = job_bus[core].start || test_run_start[core];
    assign core_abort[core] = job_bus[core].abort;
    assign core_isolated[core] = job_bus[core].isolated;
    assign core_ctx[core] = job_bus[core].ctx;
    assign core_band_valid[core] = job_bus[core].band_valid;
    assign core_band_lo[core] = job_bus[core].band_lo;
    assign job_bus[core].busy = core_busy[core];
    assign job_bus[core].evt_valid = core_evt_valid[core];
    assign job_bus[core].evt = core_evt[core];
  end

  // job plans, keyed by tag
  typedef struct {
    int run_cycles;
    int walk_cycles;
    int score;
    int query_start;
    int query_end;
    int target_start;
    int target_end;
    int words;
    bit tb_overflow;
    int hang_mask;
    int poison_mask;
    int link_mask;
    int fetch_slverr_mask;
    int fetch_decerr_mask;
    int flush_slverr_mask;
    int flush_decerr_mask;
    int flush_delay;
    int band_count;
    int band_first;
    int band_gap;
  } plan_t;

  plan_t  plans           [int unsigned];
  desc_t  descs           [int unsigned];
  int     core_attempts   [int unsigned];
  int     fetch_attempts  [int unsigned];
  longint start_cycle     [int unsigned];
  longint abort_cycle     [int unsigned];
  int     start_count     [int unsigned];
  int     start_first     [int unsigned];
  cpl_t   completions     [int unsigned];
  int     completion_count[int unsigned];
  cpl_t   cpl_order       [$];

  function automatic plan_t default_plan();
    plan_t plan;
    plan.run_cycles = 40;
    plan.walk_cycles = 10;
    plan.score = 100;
    plan.query_start = 2;
    plan.query_end = 30;
    plan.target_start = 3;
    plan.target_end = 33;
    plan.words = 5;
    plan.tb_overflow = 0;
    plan.hang_mask = 0;
    plan.poison_mask = 0;
    plan.link_mask = 0;
    plan.fetch_slverr_mask = 0;
    plan.fetch_decerr_mask = 0;
    plan.flush_slverr_mask = 0;
    plan.flush_decerr_mask = 0;
    plan.flush_delay = 5;
    plan.band_count = 0;
    plan.band_first = 4;
    plan.band_gap = 5;
    return plan;
  endfunction

  function automatic int unsigned ctx_tag(input job_ctx_t ctx);
    logic [NUM_SYMBOLS*NUM_SYMBOLS*SUBST_W-1:0] bits;
    bits = ctx.matrix;
    return bits[31:0];
  endfunction

  function automatic desc_t make_desc(
      input int unsigned tag, input mode_e mode = MODE_GLOBAL, input bit score_only = 0,
      input int group_log2 = 0, input int query_len = 32, input int target_len = 32,
      input int band_lo = -8, input int band_width = 24, input int cigar_cap = 64);
    desc_t desc;
    logic [NUM_SYMBOLS*NUM_SYMBOLS*SUBST_W-1:0] bits;
    desc = '0;
    desc.tag = tag;
    desc.mode = mode;
    desc.score_only = score_only;
    desc.group_log2 = 3'(group_log2);
    desc.query_addr = {32'h1000_0000 | tag, 32'h0};
    desc.target_addr = {32'h2000_0000 | tag, 32'h0};
    desc.cigar_addr = {tag, 32'h0000_0100};
    desc.query_len = 16'(query_len);
    desc.target_len = 16'(target_len);
    desc.band_lo = 16'(band_lo);
    desc.band_width = 16'(band_width);
    desc.gap_open = 8'd6;
    desc.gap_extend = 8'd1;
    desc.cigar_cap = 16'(cigar_cap);
    bits = '0;
    bits[31:0] = tag;
    desc.matrix = bits;
    return desc;
  endfunction

  // core models: all cores of a group busy until the last event of the attempt
  int       result_timer [NUM_CORES];
  int       walk_timer   [NUM_CORES];
  int       error_timer  [NUM_CORES];
  int       busy_timer   [NUM_CORES];
  int       idle_timer   [NUM_CORES];
  bit       error_poison [NUM_CORES];
  job_ctx_t model_ctx    [NUM_CORES];
  job_ctx_t stale_ctx    [NUM_CORES];
  int       stale_timer  [NUM_CORES];
  bit       stale_events;
  bit       stale_band;
  int       stale_band_sent;
  int       band_timer   [NUM_CORES];
  int       band_left    [NUM_CORES];

  // a global or semi-global end cell of NEG_INF, which completes UNREACHED without a walk
  function automatic bit plan_unreached(input mode_e mode, input plan_t plan);
    return (mode != MODE_LOCAL) && (plan.score == int'(SCORE_NEG_INF));
  endfunction

  // a traceback job walks unless its store overflowed or its result has no path
  function automatic bit plan_walks(input bit score_only, input mode_e mode, input plan_t plan);
    return !score_only && !plan.tb_overflow && !((mode == MODE_LOCAL) && (plan.score == 0))
        && !plan_unreached(mode, plan);
  endfunction

  function automatic bit needs_walk(input job_ctx_t ctx, input plan_t plan);
    return plan_walks(ctx.score_only, ctx.mode, plan);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      core_busy <= '0;
      core_evt_valid <= '0;
      core_evt <= '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        result_timer[core] = -1;
        walk_timer[core]   = -1;
        error_timer[core]  = -1;
        busy_timer[core]   = -1;
        idle_timer[core]   = -1;
        stale_timer[core]  = -1;
        band_timer[core]   = -1;
      end
    end else begin
      core_evt_valid <= '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        job_ctx_t    ctx;
        plan_t       plan;
        int unsigned tag;
        int          attempt;
        int          group;

        // abort: cancel and go idle a few cycles later
        if (core_abort[core]) begin
          if (model_ctx[core].group_pos == 0 && !abort_cycle.exists(ctx_tag(model_ctx[core]))) begin
            abort_cycle[ctx_tag(model_ctx[core])] = cycle;
          end
          result_timer[core] = -1;
          walk_timer[core]   = -1;
          error_timer[core]  = -1;
          busy_timer[core]   = -1;
          band_timer[core]   = -1;
          idle_timer[core]   = 3;

          // a late event of the aborted attempt, which must be dropped
          if (stale_events) begin
            stale_ctx[core]   = model_ctx[core];
            stale_timer[core] = $urandom_range(30, 2);
          end
        end

        if (core_start[core]) begin
          ctx   = core_ctx[core];
          tag   = ctx_tag(ctx);
          group = 1 << ctx.group_log2;
          if (core_busy[core] && idle_timer[core] < 0)
            fail($sformatf("start to busy core %0d", core));
          if (core_isolated[core]) fail($sformatf("start to isolated core %0d", core));
          if (!plans.exists(tag)) begin
            fail($sformatf("core %0d started unknown tag %0d", core, tag));
          end else begin
            plan = plans[tag];
            if (ctx.group_pos == 0) begin
              core_attempts[tag] = core_attempts.exists(tag) ? core_attempts[tag] + 1 : 1;
              if (!start_cycle.exists(tag)) start_cycle[tag] = cycle;
              start_count[tag] = start_count.exists(tag) ? start_count[tag] + 1 : 1;
              start_first[tag] = 32'(ctx.first_core);
            end
            attempt = core_attempts[tag] - 1;
            model_ctx[core] = ctx;
            core_busy[core] <= 1'b1;
            idle_timer[core] = -1;
            result_timer[core] = -1;
            walk_timer[core] = -1;
            error_timer[core] = -1;
            busy_timer[core] = needs_walk(ctx, plan) ? plan.run_cycles + plan.walk_cycles :
                plan.run_cycles;
            if (plan.hang_mask[attempt]) busy_timer[core] = -1;
            band_timer[core] = -1;
            if (32'(ctx.group_pos) == group - 1) begin
              band_left[core] = plan.band_count;
              if (plan.band_count > 0) band_timer[core] = plan.band_first;
              if (plan.poison_mask[attempt] || plan.link_mask[attempt]) begin
                error_timer[core]  = plan.run_cycles / 2;
                error_poison[core] = plan.poison_mask[attempt];
              end else if (!plan.hang_mask[attempt]) begin
                result_timer[core] = plan.run_cycles;
              end
            end
            if ((ctx.group_pos == 0) && !plan.hang_mask[attempt] && !plan.poison_mask[attempt]
                && !plan.link_mask[attempt] && needs_walk(
                    ctx, plan
                )) begin
              walk_timer[core] = plan.run_cycles + plan.walk_cycles;
            end
          end
        end

        // events
        ctx  = model_ctx[core];
        plan = plans.exists(ctx_tag(ctx)) ? plans[ctx_tag(ctx)] : default_plan();
        if (band_timer[core] == 0) begin
          core_evt_valid[core] <= 1'b1;
          core_evt[core] <= '{
              default: '0,
              kind: CORE_EVT_BAND,
              slot: ctx.slot,
              epoch: ctx.epoch,
              score: '0,
              query_end: '0,
              target_end: '0,
              query_start: '0,
              target_start: '0,
              cigar_words: '0,
              tb_overflow: 1'b0,
              poisoned: 1'b0,
              link_error: 1'b0,
              band_lo: band_off_t'($urandom)
          };
          band_left[core]--;
          band_timer[core] = (band_left[core] > 0) ? plan.band_gap : -1;
        end
        if (result_timer[core] == 0) begin
          core_evt_valid[core] <= 1'b1;
          core_evt[core] <= '{
              default: '0,
              kind: CORE_EVT_RESULT,
              slot: ctx.slot,
              epoch: ctx.epoch,
              score: score_t'(plan.score),
              query_end: qlen_t'(plan.query_end),
              target_end: tlen_t'(plan.target_end),
              query_start: '0,
              target_start: '0,
              cigar_words: '0,
              tb_overflow: plan.tb_overflow,
              poisoned: 1'b0,
              link_error: 1'b0,
              band_lo: '0
          };
        end
        if (walk_timer[core] == 0) begin
          core_evt_valid[core] <= 1'b1;
          core_evt[core] <= '{
              default: '0,
              kind: CORE_EVT_WALK_DONE,
              slot: ctx.slot,
              epoch: ctx.epoch,
              score: '0,
              query_end: '0,
              target_end: '0,
              query_start: qlen_t'(plan.query_start),
              target_start: tlen_t'(plan.target_start),
              cigar_words: 28'(plan.words),
              tb_overflow: 1'b0,
              poisoned: 1'b0,
              link_error: 1'b0,
              band_lo: '0
          };
        end
        if (error_timer[core] == 0) begin
          core_evt_valid[core] <= 1'b1;
          core_evt[core] <= '{
              default: '0,
              kind: CORE_EVT_ERROR,
              slot: ctx.slot,
              epoch: ctx.epoch,
              score: '0,
              query_end: '0,
              target_end: '0,
              query_start: '0,
              target_start: '0,
              cigar_words: '0,
              tb_overflow: 1'b0,
              poisoned: error_poison[core],
              link_error: !error_poison[core],
              band_lo: '0
          };
        end
        if (stale_timer[core] == 0 && result_timer[core] != 0 && walk_timer[core] != 0
            && error_timer[core] != 0) begin
          core_evt_valid[core] <= 1'b1;
          if (stale_band) stale_band_sent++;
          core_evt[core] <= '{
              default: '0,
              kind: stale_band ? CORE_EVT_BAND : CORE_EVT_RESULT,
              slot: stale_ctx[core].slot,
              epoch: stale_ctx[core].epoch,
              score: score_t'(7777),
              query_end: '0,
              target_end: '0,
              query_start: '0,
              target_start: '0,
              cigar_words: '0,
              tb_overflow: 1'b0,
              poisoned: 1'b0,
              link_error: 1'b0,
              band_lo: band_off_t'($urandom)
          };
        end
        if (busy_timer[core] == 0 || idle_timer[core] == 0) core_busy[core] <= 1'b0;
        if (result_timer[core] >= 0) result_timer[core]--;
        if (walk_timer[core] >= 0) walk_timer[core]--;
        if (error_timer[core] >= 0) error_timer[core]--;
        if (busy_timer[core] >= 0) busy_timer[core]--;
        if (idle_timer[core] >= 0) idle_timer[core]--;
        if (stale_timer[core] >= 0) stale_timer[core]--;
        if (band_timer[core] >= 0) band_timer[core]--;
      end
    end
  end

  // each band decision of a running group reaches every core of the group exactly
  // BAND_RELAY_CYCLES after its event, and none reaches a core at or after its abort
  localparam int BAND_RELAY_CYCLES = 3;

  typedef struct {
    longint    due;
    band_off_t lo;
  } band_expect_t;

  band_expect_t band_expected[NUM_CORES]    [$];
  job_ctx_t     band_ctx     [NUM_CORES];
  bit           band_running [NUM_CORES];
  int           band_pulses  [int unsigned];
  int           band_relayed;
  int           band_dropped;
  int           ctx_checks;

  // the context that every start carries, from the descriptor alone
  task automatic check_start_ctx(input int core, input job_ctx_t ctx);
    desc_t desc;
    int    clip_low;
    int    clip_high;
    if (!descs.exists(ctx_tag(ctx))) return;
    desc = descs[ctx_tag(ctx)];
    clip_of(desc, clip_low, clip_high);
    ctx_checks++;
    if (ctx.band_lo !== desc.band_lo) begin
      fail($sformatf(
           "core %0d started tag %0d at offset %0d, descriptor %0d",
           core,
           desc.tag,
           $signed(
               ctx.band_lo
           ),
           $signed(
               desc.band_lo
           )
           ));
    end
    if (32'(ctx.band_step) != band_step_of(desc) || 32'(ctx.period) != period_of(desc)) begin
      fail($sformatf(
           "core %0d tag %0d: step %0d period %0d, expected %0d and %0d",
           core,
           desc.tag,
           ctx.band_step,
           ctx.period,
           band_step_of(
               desc
           ),
           period_of(
               desc
           )
           ));
    end
    if (32'(ctx.clip_lo) != clip_low || 32'(ctx.clip_hi) != clip_high) begin
      fail($sformatf(
           "core %0d tag %0d: clip %0d..%0d, expected %0d..%0d",
           core,
           desc.tag,
           $signed(
               ctx.clip_lo
           ),
           $signed(
               ctx.clip_hi
           ),
           clip_low,
           clip_high
           ));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        band_expected[core].delete();
        band_running[core] = 0;
      end
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_abort[core]) begin
          band_running[core] = 0;
          while (band_expected[core].size() > 0 && band_expected[core][$].due >= cycle) begin
            void'(band_expected[core].pop_back());
            band_dropped++;
          end
        end
        if (core_start[core]) begin
          if (band_expected[core].size() > 0)
            fail($sformatf("core %0d started with offsets due", core));
          band_running[core] = 1;
          band_ctx[core] = core_ctx[core];
          check_start_ctx(core, core_ctx[core]);
        end
      end

      for (int core = 0; core < NUM_CORES; core++) begin
        job_ctx_t ctx;
        ctx = band_ctx[core];
        if (core_evt_valid[core] && core_evt[core].kind == CORE_EVT_BAND && band_running[core]
            && core_evt[core].slot == ctx.slot && core_evt[core].epoch == ctx.epoch) begin
          for (int member = 0; member < (1 << ctx.group_log2); member++) begin
            band_expected[32'(ctx.first_core)+member].push_back('{cycle + BAND_RELAY_CYCLES,
                                                                core_evt[core].band_lo});
          end
        end
      end

      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_band_valid[core]) begin
          int unsigned tag;
          tag = ctx_tag(band_ctx[core]);
          band_relayed++;
          band_pulses[tag] = band_pulses.exists(tag) ? band_pulses[tag] + 1 : 1;
          if (band_expected[core].size() == 0) begin
            fail($sformatf(
                 "core %0d: offset %0d relayed with none due", core, $signed(core_band_lo[core])));
          end else if (band_expected[core][0].due != cycle
                       || band_expected[core][0].lo !== core_band_lo[core]) begin
            fail($sformatf(
                 "core %0d: offset %0d relayed at %0d, expected %0d at %0d",
                 core,
                 $signed(
                     core_band_lo[core]
                 ),
                 cycle,
                 $signed(
                     band_expected[core][0].lo
                 ),
                 band_expected[core][0].due
                 ));
          end
          if (band_expected[core].size() > 0) void'(band_expected[core].pop_front());
        end
        if (band_expected[core].size() > 0 && band_expected[core][0].due < cycle) begin
          fail($sformatf(
               "core %0d: offset %0d due at %0d never relayed",
               core,
               $signed(
                   band_expected[core][0].lo
               ),
               band_expected[core][0].due
               ));
          void'(band_expected[core].pop_front());
        end
      end
    end
  end

  // descriptor source
  desc_t        desc_queue      [$];
  logic  [15:0] desc_index_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_bus.valid <= 1'b0;
      desc_index_next = '0;
    end else begin
      if (desc_bus.valid && desc_bus.ready) begin
        void'(desc_queue.pop_front());
        desc_index_next++;
      end
      desc_bus.valid <= (desc_queue.size() > 0);
      if (desc_queue.size() > 0) begin
        desc_bus.desc  <= desc_queue[0];
        desc_bus.index <= desc_index_next;
      end
    end
  end

  // DMA model
  typedef struct {
    longint      due;
    slot_t       slot;
    epoch_t      epoch;
    logic [1:0]  resp;
    logic [63:0] first;
  } dma_report_t;

  dma_report_t        fail_queue              [        $];
  dma_report_t        flushed_queue           [        $];
  int                 cpl_ready_percent = 100;
  int                 stop_count              [NUM_CORES];
  int                 stop_delay;
  int                 stop_latency = 4;
  bit                 dma_busy_hold;
  logic        [63:0] slot_cigar_addr         [NUM_CORES];
  logic        [15:0] slot_cigar_cap          [NUM_CORES];
  int unsigned        slot_tag                [NUM_CORES];
  int                 fetch_count;

  // a test can hold the flush path, which the DMA itself never does
  bit flush_hold = 0;

  assign dma_bus.fetch_ready = rst_n;
  assign dma_bus.flush_ready = rst_n && !flush_hold;
  assign dma_bus.stop_open = 1'b0;
  assign dma_bus.open_slots = '0;
  assign dma_bus.buffer_up = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_bus.fail_valid <= 1'b0;
      dma_bus.flushed_valid <= 1'b0;
      dma_bus.stop_done <= 1'b0;
      dma_bus.cpl_ready <= 1'b0;
      stop_delay  = -1;
      fetch_count = 0;
      fail_queue.delete();
      flushed_queue.delete();
    end else begin
      dma_bus.fail_valid <= 1'b0;
      dma_bus.flushed_valid <= 1'b0;
      dma_bus.stop_done <= 1'b0;
      dma_bus.cpl_ready <= ($urandom_range(99) < cpl_ready_percent);

      // fetch at dispatch
      if (dma_bus.fetch_valid && dma_bus.fetch_ready) begin
        int unsigned tag;
        int attempt;
        plan_t plan;
        dma_report_t report;
        tag = dma_bus.fetch_cigar_addr[63:32];
        fetch_count++;
        fetch_attempts[tag] = fetch_attempts.exists(tag) ? fetch_attempts[tag] + 1 : 1;
        attempt = fetch_attempts[tag] - 1;
        slot_cigar_addr[dma_bus.fetch_slot] = dma_bus.fetch_cigar_addr;
        slot_cigar_cap[dma_bus.fetch_slot] = dma_bus.fetch_cigar_cap;
        slot_tag[dma_bus.fetch_slot] = tag;
        plan = plans.exists(tag) ? plans[tag] : default_plan();
        if (plan.fetch_slverr_mask[attempt] || plan.fetch_decerr_mask[attempt]) begin
          report.due   = cycle + 12;
          report.slot  = dma_bus.fetch_slot;
          report.epoch = dma_bus.fetch_epoch;
          report.resp  = plan.fetch_decerr_mask[attempt] ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
          report.first = '0;
          fail_queue.push_back(report);
        end
      end

      // CIGAR flush, answered after the write responses
      if (dma_bus.flush_valid && dma_bus.flush_ready) begin
        int unsigned tag;
        int attempt;
        plan_t plan;
        dma_report_t report;
        tag = slot_tag[dma_bus.flush_slot];
        attempt = fetch_attempts[tag] - 1;
        plan = plans[tag];
        report.due = cycle + plan.flush_delay;
        report.slot = dma_bus.flush_slot;
        report.epoch = dma_bus.flush_epoch;
        report.resp = plan.flush_decerr_mask[attempt] ? AXI_RESP_DECERR :
            plan.flush_slverr_mask[attempt] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (32'(dma_bus.flush_words) > 32'(slot_cigar_cap[dma_bus.flush_slot])) begin
          report.first = slot_cigar_addr[dma_bus.flush_slot];
        end else begin
          report.first = slot_cigar_addr[dma_bus.flush_slot]
              + 64'(4 * (32'(slot_cigar_cap[dma_bus.flush_slot]) - 32'(dma_bus.flush_words)));
        end
        flushed_queue.push_back(report);
      end

      if (fail_queue.size() > 0 && fail_queue[0].due <= cycle) begin
        dma_bus.fail_valid <= 1'b1;
        dma_bus.fail_slot  <= fail_queue[0].slot;
        dma_bus.fail_epoch <= fail_queue[0].epoch;
        dma_bus.fail_resp  <= fail_queue[0].resp;
        void'(fail_queue.pop_front());
      end

      if (flushed_queue.size() > 0 && flushed_queue[0].due <= cycle) begin
        dma_bus.flushed_valid <= 1'b1;
        dma_bus.flushed_slot  <= flushed_queue[0].slot;
        dma_bus.flushed_epoch <= flushed_queue[0].epoch;
        dma_bus.flushed_resp  <= flushed_queue[0].resp;
        dma_bus.flushed_first <= flushed_queue[0].first;
        void'(flushed_queue.pop_front());
      end

      // stop: answer a few cycles later while the request is held
      if (dma_bus.stop_valid && !dma_bus.stop_done) begin
        if (stop_delay < 0) stop_delay = stop_latency;
        else if (stop_delay == 0) begin
          dma_bus.stop_done <= 1'b1;
          stop_count[dma_bus.stop_slot]++;
          stop_delay = -1;
        end else begin
          stop_delay--;
        end
      end

      // completions
      if (dma_bus.cpl_valid && dma_bus.cpl_ready) begin
        cpl_t entry;
        entry = dma_bus.cpl;
        completions[entry.tag] = entry;
        completion_count[entry.tag] = completion_count.exists(entry.tag) ?
            completion_count[entry.tag] + 1 : 1;
        cpl_order.push_back(entry);
      end
    end
  end

  // DMA status, with a completion published one cycle after it is taken
  dma_sts_t dma_sts_drive;
  logic     published_q;
  logic     race_pulse;

  always @(posedge clk) begin
    if (!rst_n) published_q <= 1'b0;
    else published_q <= dma_bus.cpl_valid && dma_bus.cpl_ready;
  end

  always_comb begin
    dma_sts = dma_sts_drive;
    dma_sts.cpl_published = published_q || race_pulse;
    dma_sts.busy = dma_busy_hold;
  end

  // expected completion from the plan, independent of the design
  function automatic bit band_ok_at(input desc_t desc, input int lo);
    int nq;
    int nt;
    int width;
    nq = desc.query_len;
    nt = desc.target_len;
    width = desc.band_width;
    if (desc.mode == MODE_GLOBAL) begin
      return ((nt - 1) - (nq - 1) - lo >= 0) && ((nt - 1) - (nq - 1) - lo < width);
    end
    for (int row = (desc.mode == MODE_SEMI) ? nq - 1 : 0; row < nq; row++) begin
      for (int step = 0; step < width; step++) begin
        int column;
        column = row + lo + step;
        if (column >= 0 && column < nt) return 1;
        if (column >= nt) break;
      end
    end
    return 0;
  endfunction

  function automatic bit band_ok(input desc_t desc);
    return band_ok_at(desc, $signed(desc.band_lo));
  endfunction

  function automatic int band_step_of(input desc_t desc);
    int half;
    half = desc.band_width / 2;
    return (desc.band_shift < half) ? desc.band_shift : half;
  endfunction

  function automatic int band_passes_of(input desc_t desc);
    int rows;
    rows = (1 << desc.group_log2) * PES_PER_CORE;
    return (desc.query_len + rows - 1) / rows;
  endfunction

  // offsets of the last pass that still end the job, found by trying each offset
  function automatic void last_pass_offsets(input desc_t desc, output int low, output int high);
    high = desc.target_len;
    while (!band_ok_at(desc, high)) high--;
    low = -(desc.query_len + desc.band_width);
    while (!band_ok_at(desc, low)) low++;
  endfunction

  // pass 1 at the descriptor's offset, then D at most per pass up to pass P-1
  function automatic bit reach_ok(input desc_t desc);
    int low;
    int high;
    int first;
    int last;
    int step;
    if (desc.mode == MODE_LOCAL) return band_ok(desc);
    last_pass_offsets(desc, low, high);
    step  = band_step_of(desc);
    first = $signed(desc.band_lo);
    last  = first;
    for (int pass = 2; pass < band_passes_of(desc); pass++) begin
      first -= step;
      last += step;
    end
    return (last >= low) && (first <= high);
  endfunction

  // offsets of pass 2 from which pass P-1 can still be reached, going back from P-1
  localparam int OFFSET_MIN = -(1 << (BAND_OFF_W - 1));
  localparam int OFFSET_MAX = (1 << (BAND_OFF_W - 1)) - 1;

  function automatic void clip_of(input desc_t desc, output int low, output int high);
    int step;
    low  = OFFSET_MIN;
    high = OFFSET_MAX;
    if (desc.mode == MODE_LOCAL || band_passes_of(desc) <= 2) return;
    last_pass_offsets(desc, low, high);
    step = band_step_of(desc);
    for (int pass = band_passes_of(desc) - 1; pass > 2; pass--) begin
      low -= step;
      high += step;
    end
    if (low < OFFSET_MIN) low = OFFSET_MIN;
    if (high > OFFSET_MAX) high = OFFSET_MAX;
  endfunction

  function automatic int period_of(input desc_t desc);
    int rows;
    int period;
    rows   = (1 << desc.group_log2) * PES_PER_CORE;
    period = 2 * rows + 8 * (1 << desc.group_log2) + 40 + band_step_of(desc);
    return (desc.band_width > period) ? int'(desc.band_width) : period;
  endfunction

  // the band and length rules as the reference model reads them, sequences of any bases
  function automatic bit model_invalid(input desc_t desc);
    msw_ref_pkg::ref_job_t job;
    job.query.delete();
    job.target.delete();
    job.mode = (desc.mode == MODE_GLOBAL) ? msw_ref_pkg::REF_MODE_GLOBAL :
        (desc.mode == MODE_SEMI) ? msw_ref_pkg::REF_MODE_SEMI :
        (desc.mode == MODE_LOCAL) ? msw_ref_pkg::REF_MODE_LOCAL : -1;
    job.band_lo = $signed(desc.band_lo);
    job.band_width = desc.band_width;
    for (int base = 0; base < desc.query_len; base++) job.query.push_back(0);
    for (int base = 0; base < desc.target_len; base++) job.target.push_back(0);
    msw_ref_pkg::ref_set_band(job, desc.band_shift, desc.group_log2, PES_PER_CORE);
    return msw_ref_pkg::ref_job_invalid(job, desc.group_log2);
  endfunction

  function automatic bit bench_invalid(input desc_t desc);
    if (desc.mode == MODE_INVALID) return 1;
    if (desc.query_len == 0 || desc.query_len > 16384) return 1;
    if (desc.target_len == 0 || desc.target_len > 32768) return 1;
    if (desc.band_width == 0 || desc.band_width > 2048) return 1;
    if (desc.group_log2 > 4) return 1;
    if (desc.band_shift > 64) return 1;
    return !reach_ok(desc);
  endfunction

  // the status comes from the model, and the bench's own rule must agree with it
  function automatic bit desc_invalid(input desc_t desc);
    bit invalid;
    invalid = model_invalid(desc);
    if (invalid != bench_invalid(desc)) begin
      errors++;
      $error("tag %0d: the model reads the descriptor as %s, the bench as %s", desc.tag,
             invalid ? "invalid" : "valid", invalid ? "valid" : "invalid");
    end
    return invalid || (!desc.score_only && desc.cigar_addr[1:0] != 0);
  endfunction

  function automatic cpl_t expected_cpl(input desc_t desc, input plan_t plan, input bit no_cores,
                                        input logic [15:0] index);
    cpl_t entry;
    bit   retried;
    entry = '0;
    entry.tag = desc.tag;
    entry.score_only = desc.score_only;
    entry.desc_index = index;
    if (desc_invalid(desc)) begin
      entry.status = STATUS_INVALID;
      return entry;
    end
    if (no_cores) begin
      entry.status = STATUS_NO_CORES;
      return entry;
    end
    retried = 0;
    for (int attempt = 0; attempt < 2; attempt++) begin
      status_e failure;
      bit retryable;
      bit failed;
      failed = 1;
      retryable = 1;
      if (plan.hang_mask[attempt]) failure = STATUS_WATCHDOG;
      else if (plan.poison_mask[attempt]) failure = STATUS_MEM_ERROR;
      else if (plan.link_mask[attempt]) failure = STATUS_LINK_ERROR;
      else if (plan.fetch_decerr_mask[attempt]) begin
        failure   = STATUS_DMA_DECERR;
        retryable = 0;
      end else if (plan.fetch_slverr_mask[attempt]) failure = STATUS_DMA_SLVERR;
      else if (needs_walk_desc(desc, plan) && plan.flush_decerr_mask[attempt]) begin
        failure   = STATUS_DMA_DECERR;
        retryable = 0;
      end else if (needs_walk_desc(desc, plan) && plan.flush_slverr_mask[attempt]) begin
        failure = STATUS_DMA_SLVERR;
      end else failed = 0;
      if (!failed) break;
      if (!retryable || attempt == 1) begin
        entry.status  = failure;
        entry.retried = retried;
        return entry;
      end
      retried = 1;
    end
    entry.retried = retried;
    if (plan_unreached(desc.mode, plan)) begin
      entry.status = STATUS_UNREACHED;
      entry.score  = 32'(plan.score);
      return entry;
    end
    if ((desc.mode == MODE_LOCAL) && (plan.score == 0)) begin
      entry.status = STATUS_OK;
      entry.cigar_first = desc.cigar_addr + 64'(4 * 32'(desc.cigar_cap));
      return entry;
    end
    entry.score = 32'(plan.score);
    entry.query_end = 16'(plan.query_end);
    entry.target_end = 16'(plan.target_end);
    if (desc.score_only) begin
      entry.status = STATUS_OK;
    end else if (plan.tb_overflow) begin
      entry.status = STATUS_TB_OVERFLOW;
    end else begin
      entry.query_start  = 16'(plan.query_start);
      entry.target_start = 16'(plan.target_start);
      entry.cigar_words  = (plan.words > 65535) ? 16'hFFFF : 16'(plan.words);
      if (plan.words > desc.cigar_cap) begin
        entry.status = STATUS_CIGAR_OVERFLOW;
        entry.cigar_first = desc.cigar_addr;
      end else begin
        entry.status = STATUS_OK;
        entry.cigar_first = desc.cigar_addr + 64'(4 * (32'(desc.cigar_cap) - plan.words));
      end
    end
    return entry;
  endfunction

  function automatic bit needs_walk_desc(input desc_t desc, input plan_t plan);
    return plan_walks(desc.score_only, desc.mode, plan);
  endfunction

  // submission and checks
  cpl_t        expected     [int unsigned];
  logic [15:0] submit_index;

  task automatic submit(input desc_t desc, input plan_t plan, input bit no_cores = 0);
    if (plan.band_count > 0 && plan.band_first + (plan.band_count - 1) * plan.band_gap >= plan.run_cycles)
      fail($sformatf("plan of tag %0d decides after its result", desc.tag));
    plans[desc.tag] = plan;
    descs[desc.tag] = desc;
    expected[desc.tag] = expected_cpl(desc, plan, no_cores, submit_index);
    submit_index++;
    desc_queue.push_back(desc);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_completions(input int count, input int limit = TIMEOUT_CYCLES);
    int waited;
    waited = 0;
    while (cpl_order.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cpl_order.size() < count) begin
      fail($sformatf("%0d of %0d completions after %0d cycles", cpl_order.size(), count, limit));
    end
  endtask

  task automatic check_completion(input int unsigned tag);
    cpl_t seen;
    cpl_t want;
    want = expected[tag];
    if (!completions.exists(tag)) begin
      fail($sformatf("tag %0d never completed", tag));
      return;
    end
    seen = completions[tag];
    seen.phase = 1'b0;
    if (completion_count[tag] != 1)
      fail($sformatf("tag %0d completed %0d times", tag, completion_count[tag]));
    if (seen !== want) begin
      fail($sformatf(
           "tag %0d: status %0d retried %0d score %0d q %0d..%0d t %0d..%0d n %0d first 0x%0h idx %0d, expected status %0d retried %0d score %0d q %0d..%0d t %0d..%0d n %0d first 0x%0h idx %0d",
           tag,
           seen.status,
           seen.retried,
           $signed(
               seen.score
           ),
           seen.query_start,
           seen.query_end,
           seen.target_start,
           seen.target_end,
           seen.cigar_words,
           seen.cigar_first,
           seen.desc_index,
           want.status,
           want.retried,
           $signed(
               want.score
           ),
           want.query_start,
           want.query_end,
           want.target_start,
           want.target_end,
           want.cigar_words,
           want.cigar_first,
           want.desc_index
           ));
    end
  endtask

  task automatic check_all();
    foreach (expected[tag]) check_completion(tag);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic enable_host(input int scale = 2, input int latency = 512);
    reg_write(REG_WDOG_SCALE, 32'(scale));
    reg_write(REG_WDOG_LATENCY, 32'(latency));
    reg_write(REG_CTRL, 32'h1);
  endtask

  // command pulses seen on the configuration
  int            abort_pulses;
  logic   [31:0] abort_pulse_tag;
  int            abort_all_pulses;
  int            dq_clear_pulses;
  int            cq_clear_pulses;
  int            log_pop_pulses;
  int            corr_clear_pulses;
  int            drain_done_pulses;
  longint        drain_done_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_pulses <= 0;
      abort_all_pulses <= 0;
      dq_clear_pulses <= 0;
      cq_clear_pulses <= 0;
      log_pop_pulses <= 0;
      corr_clear_pulses <= 0;
      drain_done_pulses <= 0;
    end else begin
      if (cfg.abort_tag_valid) begin
        abort_pulses <= abort_pulses + 1;
        abort_pulse_tag <= cfg.abort_tag;
      end
      if (cfg.abort_all) abort_all_pulses <= abort_all_pulses + 1;
      if (cfg.dq_error_clear) dq_clear_pulses <= dq_clear_pulses + 1;
      if (cfg.cq_error_clear) cq_clear_pulses <= cq_clear_pulses + 1;
      if (cfg.ras_log_pop) log_pop_pulses <= log_pop_pulses + 1;
      if (cfg.ras_corr_clear) corr_clear_pulses <= corr_clear_pulses + 1;
      if (sched_sts.drain_done) begin
        drain_done_pulses <= drain_done_pulses + 1;
        drain_done_cycle  <= cycle;
      end
    end
  end

  // reset values and access types
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset_value;
    logic [31:0] write_mask;
  } reg_row_t;

  task automatic test_regs();
    reg_row_t        rows          [$];
    logic     [11:0] unmapped      [$];
    int              write_latency;

    rows = '{
        '{REG_ID, 32'h4D53_5741, 32'h0},
        '{REG_VERSION, 32'h0001_0000, 32'h0},
        '{REG_BUILD, {8'd0, 8'(TB_STORE_KIB), 8'(PES_PER_CORE), 8'(NUM_CORES)}, 32'h0},
        '{REG_CTRL, 32'h0, 32'h3},
        '{REG_STATUS, 32'h1, 32'h0},
        '{REG_ABORT, 32'h0, 32'h0},
        '{REG_ABORT_ALL, 32'h0, 32'h0},
        '{REG_DQ_BASE_LO, 32'h0, 32'hFFFF_FFC0},
        '{REG_DQ_BASE_HI, 32'h0, 32'hFFFF_FFFF},
        '{REG_DQ_SIZE_LOG2, 32'h0, 32'h1F},
        '{REG_DQ_TAIL, 32'h0, 32'hFFFF},
        '{REG_DQ_HEAD, 32'h0, 32'h0},
        '{REG_DQ_ERROR, 32'h0, 32'h0},
        '{REG_CQ_BASE_LO, 32'h0, 32'hFFFF_FFE0},
        '{REG_CQ_BASE_HI, 32'h0, 32'hFFFF_FFFF},
        '{REG_CQ_SIZE_LOG2, 32'h0, 32'h1F},
        '{REG_CQ_HEAD, 32'h0, 32'hFFFF},
        '{REG_CQ_TAIL, 32'h0, 32'h0},
        '{REG_CQ_ERROR, 32'h0, 32'h0},
        '{REG_IRQ_ENABLE, 32'h0, 32'h1F},
        '{REG_IRQ_STATUS, 32'h0, 32'h0},
        '{REG_WDOG_SCALE, 32'h2, 32'h7},
        '{REG_WDOG_LATENCY, 32'd512, 32'hFFFF},
        '{REG_RAS_CORR, 32'h0, 32'h0},
        '{REG_RAS_UNCORR, 32'h0, 32'h0},
        '{REG_RAS_CORR_THRESH, 32'hFFFF, 32'hFFFF},
        '{REG_RAS_ISOLATE, 32'h0, 32'((1 << NUM_CORES) - 1)},
        '{REG_RAS_ISOLATED, 32'h0, 32'h0},
        '{REG_RAS_LOG_COUNT, 32'h0, 32'h0},
        '{REG_RAS_LOG_POP, 32'h0, 32'h0},
        '{REG_RAS_LOG_W0, 32'h0, 32'h0},
        '{REG_RAS_LOG_W1, 32'h0, 32'h0},
        '{REG_RAS_LINK_DOWN, 32'h0, 32'h0},
        '{REG_RAS_LINK_DEAD, 32'h0, 32'h0},
        '{REG_RAS_LINK_CLEAR, 32'h0, 32'h0},
        '{REG_PERF_CTRL, 32'h0, 32'h1},
        '{REG_PERF_CYCLES_LO, 32'h0, 32'h0},
        '{REG_PERF_CYCLES_HI, 32'h0, 32'h0},
        '{REG_PERF_CELLS_LO, 32'h0, 32'h0},
        '{REG_PERF_CELLS_HI, 32'h0, 32'h0},
        '{REG_PERF_ACTIVE_LO, 32'h0, 32'h0},
        '{REG_PERF_ACTIVE_HI, 32'h0, 32'h0},
        '{REG_PERF_JOBS, 32'h0, 32'h0}
    };

    foreach (rows[row]) reg_expect(rows[row].addr, rows[row].reset_value, "after reset");

    // unmapped addresses
    unmapped = '{12'h00C, 12'h038, 12'h05C, 12'h0AC, 12'h0BC, 12'h0E0, 12'h100, 12'h7FC, 12'hFFC};
    foreach (unmapped[index]) begin
      reg_write(unmapped[index], 32'hFFFF_FFFF);
      reg_expect(unmapped[index], 32'h0, "unmapped");
    end

    // every register written with ones, then zeros; the action registers are left out
    foreach (rows[row]) begin
      logic [11:0] addr;
      addr = rows[row].addr;
      if (addr inside {REG_CTRL, REG_ABORT, REG_ABORT_ALL, REG_DQ_ERROR, REG_CQ_ERROR, REG_IRQ_STATUS,
                       REG_RAS_CORR, REG_RAS_UNCORR, REG_RAS_LOG_POP, REG_PERF_CTRL, REG_RAS_ISOLATE,
                       REG_RAS_LINK_CLEAR}) begin
        continue;
      end
      reg_write(addr, 32'hFFFF_FFFF);
      reg_expect(addr,
                 rows[row].write_mask | (rows[row].write_mask == 0 ? rows[row].reset_value : 0),
                 "after ones");
      reg_write(addr, 32'h0);
      reg_expect(addr, rows[row].write_mask == 0 ? rows[row].reset_value : 32'h0, "after zeros");
    end

    // byte strobes and independent address and data
    reg_write(REG_DQ_BASE_HI, 32'h1122_3344);
    reg_write(REG_DQ_BASE_HI, 32'hAABB_CCDD, 4'b0101);
    reg_expect(REG_DQ_BASE_HI, 32'h11BB_33DD, "strobes");
    reg_write(REG_CQ_BASE_HI, 32'h0000_1234, 4'hF, 4, 0);
    reg_expect(REG_CQ_BASE_HI, 32'h0000_1234, "address late");
    reg_write(REG_CQ_BASE_HI, 32'h0000_5678, 4'hF, 0, 5);
    reg_expect(REG_CQ_BASE_HI, 32'h0000_5678, "data late");
    if (cfg.dq_base != 64'h11BB_33DD_0000_0000) fail("dq_base not on the configuration");
    if (cfg.cq_base != 64'h0000_5678_0000_0000) fail("cq_base not on the configuration");

    // status inputs reach their fields
    @(negedge clk);
    dma_sts_drive.dq_head = 16'h1234;
    dma_sts_drive.cq_tail = 16'h4321;
    dma_sts_drive.dq_error = 1'b1;
    dma_sts_drive.dq_error_resp = 2'b10;
    dma_sts_drive.dq_error_index = 16'h00AB;
    dma_sts_drive.cq_error = 1'b1;
    dma_sts_drive.cq_error_resp = 2'b11;
    dma_sts_drive.cq_error_index = 16'h00CD;
    reg_expect(REG_DQ_HEAD, 32'h1234);
    reg_expect(REG_CQ_TAIL, 32'h4321);
    reg_expect(REG_DQ_ERROR, 32'h00AB_0005);
    reg_expect(REG_CQ_ERROR, 32'h00CD_0007);
    reg_expect(REG_STATUS, 32'hD);
    reg_expect(REG_IRQ_STATUS, 32'h6, "error edges");

    // W1C of the queue errors pulses their clears
    reg_write(REG_DQ_ERROR, 32'h0);
    reg_write(REG_DQ_ERROR, 32'h1);
    reg_write(REG_CQ_ERROR, 32'h1);
    wait_cycles(2);
    if (dq_clear_pulses != 1 || cq_clear_pulses != 1) begin
      fail($sformatf("clear pulses dq %0d cq %0d", dq_clear_pulses, cq_clear_pulses));
    end
    @(negedge clk);
    dma_sts_drive = '0;
    reg_write(REG_IRQ_STATUS, 32'h6);
    reg_expect(REG_IRQ_STATUS, 32'h0, "cleared");

    // command registers
    reg_write(REG_ABORT, 32'hCAFE_0042);
    reg_write(REG_ABORT_ALL, 32'h0);
    reg_write(REG_ABORT_ALL, 32'h1);
    reg_write(REG_RAS_LOG_POP, 32'h0);
    reg_write(REG_RAS_CORR, 32'h0);
    wait_cycles(2);
    if (abort_pulses != 1 || abort_pulse_tag != 32'hCAFE_0042) fail("abort by tag pulse");
    if (abort_all_pulses != 1) fail($sformatf("abort_all pulses %0d", abort_all_pulses));
    if (log_pop_pulses != 1) fail("log pop pulse");
    if (corr_clear_pulses != 1) fail("corrected count clear pulse");

    // interrupt follows status and enable
    reg_write(REG_IRQ_ENABLE, 32'h1);
    @(negedge clk);
    race_pulse = 1'b1;
    @(negedge clk);
    race_pulse = 1'b0;
    wait_cycles(3);
    if (irq !== 1'b1) fail("irq not raised");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    wait_cycles(3);
    if (irq !== 1'b0) fail("irq not masked");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_expect(REG_IRQ_STATUS, 32'h0);

    // latency from the handshake to the edge that performs the write
    @(negedge clk);
    u_axil.awvalid <= 1'b1;
    u_axil.awaddr  <= 12'h100;
    u_axil.wvalid  <= 1'b1;
    u_axil.wdata   <= '0;
    u_axil.wstrb   <= 4'hF;
    if (!axil.awready || !axil.wready) fail("write channel not ready");
    @(posedge clk);
    @(negedge clk);
    u_axil.awvalid <= 1'b0;
    u_axil.wvalid  <= 1'b0;
    write_latency = 0;
    while (!axil.bvalid) begin
      @(negedge clk);
      write_latency++;
    end
    @(posedge clk);
    write_latency++;

    // a hardware set and a host clear on the same edge: the set wins
    for (int offset = -2; offset <= 2; offset++) begin
      logic [31:0] status;
      @(negedge clk);
      race_pulse = 1'b1;
      @(negedge clk);
      race_pulse = 1'b0;
      reg_expect(REG_IRQ_STATUS, 32'h1, "before the race");
      @(negedge clk);
      fork
        begin
          repeat (2) @(negedge clk);
          u_axil.awvalid <= 1'b1;
          u_axil.awaddr  <= REG_IRQ_STATUS;
          u_axil.wvalid  <= 1'b1;
          u_axil.wdata   <= 32'h1;
          u_axil.wstrb   <= 4'hF;
          @(posedge clk);
          @(negedge clk);
          u_axil.awvalid <= 1'b0;
          u_axil.wvalid  <= 1'b0;
          while (!axil.bvalid) @(negedge clk);
          @(posedge clk);
        end
        begin
          repeat (2 + write_latency - 1 + offset) @(negedge clk);
          race_pulse = 1'b1;
          @(negedge clk);
          race_pulse = 1'b0;
        end
      join
      wait_cycles(2);
      reg_read(REG_IRQ_STATUS, status);
      if (status[0] !== (offset >= 0)) begin
        fail($sformatf("set %0d cycles after the clear: completion bit %0d", offset, status[0]));
      end
      if (status[0]) reg_write(REG_IRQ_STATUS, 32'h1);
    end
  endtask

  // performance counters
  task automatic test_perf();
    int cells_total;
    @(negedge clk);
    for (int core = 0; core < NUM_CORES; core++) begin
      perf_cells[core]  = PERF_PE_COUNT_W'(core + 1);
      perf_active[core] = PERF_PE_COUNT_W'(2);
    end
    repeat (100) @(negedge clk);
    perf_cells  = '0;
    perf_active = '0;
    wait_cycles(8);
    cells_total = 100 * NUM_CORES * (NUM_CORES + 1) / 2;
    reg_expect(REG_PERF_CELLS_LO, 32'(cells_total), "cells");
    reg_expect(REG_PERF_CELLS_HI, 32'h0, "cells high");
    reg_expect(REG_PERF_ACTIVE_LO, 32'(200 * NUM_CORES), "active");
    reg_expect(REG_PERF_ACTIVE_HI, 32'h0, "active high");
    reg_expect(REG_PERF_CYCLES_LO, 32'h0, "cycles without jobs");

    reg_write(REG_PERF_CTRL, 32'h1);
    @(negedge clk);
    perf_cells = '1;
    repeat (50) @(negedge clk);
    perf_cells = '0;
    wait_cycles(8);
    reg_expect(REG_PERF_CELLS_LO, 32'(cells_total), "frozen");
    reg_expect(REG_PERF_CTRL, 32'h1, "freeze bit");

    reg_write(REG_PERF_CTRL, 32'h2);
    wait_cycles(2);
    reg_expect(REG_PERF_CTRL, 32'h0, "clear is self-clearing");
    reg_expect(REG_PERF_CELLS_LO, 32'h0, "cleared");
    reg_expect(REG_PERF_ACTIVE_LO, 32'h0, "cleared");
  endtask

  // descriptor rules
  typedef struct {
    desc_t desc;
    bit    invalid;
    bit    no_cores;
  } case_t;

  task automatic test_invalid();
    case_t cases[$];
    desc_t desc;
    int unsigned tag;
    plan_t plan;

    enable_host();
    tag  = 100;
    plan = default_plan();

    desc = make_desc(tag++);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_INVALID);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 0, 32);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_LOCAL, 1, 0, 16385, 32, -16400, 2048);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_LOCAL, 1, 0, 16384, 32, -16000, 2048);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 0, -8, 24);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_LOCAL, 1, 0, 32, 32769, 0, 64);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_LOCAL, 1, 0, 32, 32768, 0, 64);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 32, -8, 0);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 32, -8, 2049);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 32, -1024, 2048);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 5);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 7);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 4);
    cases.push_back('{desc, 0, 1});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 3);
    cases.push_back('{desc, 0, 0});

    // CIGAR buffer alignment matters only with traceback
    desc = make_desc(tag++);
    desc.cigar_addr[1:0] = 2'b10;
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 1);
    desc.cigar_addr[1:0] = 2'b01;
    cases.push_back('{desc, 0, 0});

    // global end cell at both band edges and just outside
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 40, 8, 24);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 40, -15, 24);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 40, 9, 24);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_GLOBAL, 0, 0, 32, 40, -16, 24);
    cases.push_back('{desc, 1, 0});

    // semi-global last row
    desc = make_desc(tag++, MODE_SEMI, 0, 0, 40, 10, -30, 4);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_SEMI, 0, 0, 40, 10, -29, 4);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_SEMI, 0, 0, 10, 10, -12, 4);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_SEMI, 0, 0, 10, 10, -13, 4);
    cases.push_back('{desc, 1, 0});

    // local: any computed cell
    desc = make_desc(tag++, MODE_LOCAL, 0, 0, 5, 10, 9, 3);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_LOCAL, 0, 0, 5, 10, 10, 3);
    cases.push_back('{desc, 1, 0});
    desc = make_desc(tag++, MODE_LOCAL, 0, 0, 5, 10, -6, 3);
    cases.push_back('{desc, 0, 0});
    desc = make_desc(tag++, MODE_LOCAL, 0, 0, 5, 10, -7, 3);
    cases.push_back('{desc, 1, 0});

    foreach (cases[index]) begin
      if (desc_invalid(cases[index].desc) != cases[index].invalid) begin
        fail($sformatf("bench rule disagrees on case %0d", index));
      end
      submit(cases[index].desc, plan, cases[index].no_cores);
    end
    wait_completions(cases.size());
    wait_cycles(50);
    check_all();
    foreach (cases[index]) begin
      if ((cases[index].invalid || cases[index].no_cores) && start_count.exists(
              cases[index].desc.tag
          )) begin
        fail($sformatf("tag %0d started", cases[index].desc.tag));
      end
    end
    reg_expect(REG_PERF_JOBS, 32'(cases.size()), "jobs completed");
  endtask

  // first run of healthy idle cores, no wrap, in order
  task automatic test_alloc();
    plan_t plan;
    plan_t short_plan;

    enable_host();
    plan = default_plan();
    plan.run_cycles = 400;
    short_plan = default_plan();

    submit(make_desc(1, MODE_GLOBAL, 0, 2), plan);
    submit(make_desc(2, MODE_GLOBAL, 0, 1), plan);
    submit(make_desc(3, MODE_GLOBAL, 0, 2), short_plan);
    submit(make_desc(4, MODE_GLOBAL, 0, 0), short_plan);
    submit(make_desc(5, MODE_GLOBAL, 0, 4), short_plan, 1);
    submit(make_desc(6, MODE_GLOBAL, 0, 3), short_plan);
    wait_completions(6);
    wait_cycles(50);
    check_all();

    if (start_first[1] != 0 || start_first[2] != 4 || start_first[3] != 0) begin
      fail($sformatf(
           "groups at %0d %0d %0d, expected 0 4 0", start_first[1], start_first[2], start_first[3]
           ));
    end
    if (start_cycle[3] < start_cycle[1] + 400) fail("group of four wrapped or overlapped");
    if (start_cycle[4] < start_cycle[3]) fail("dispatch out of order");
    if (start_first[6] != 0) fail("full-width group not at core 0");
  endtask

  // limit = ((P*T + Nq + Nt) << scale) + (8 + P) * latency
  function automatic longint watchdog_limit(input desc_t desc, input int scale, input int latency);
    longint passes;
    longint period;
    longint limit;
    passes = band_passes_of(desc);
    period = period_of(desc);
    limit = ((passes * period + desc.query_len + desc.target_len) << scale) + (8 + passes) * latency;
    return (limit > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : limit;
  endfunction

  task automatic test_wdog();
    plan_t         plan;
    desc_t         desc;
    longint        limit;
    logic   [31:0] value;

    enable_host(1, 3);
    reg_write(REG_IRQ_ENABLE, 32'h8);

    plan = default_plan();
    plan.hang_mask = 1;
    desc = make_desc(11, MODE_GLOBAL, 0, 1, 100, 110, -2, 24);
    submit(desc, plan);
    wait_completions(1);
    limit = watchdog_limit(desc, 1, 3);
    if (abort_cycle[11] - start_cycle[11] < limit - 2 || abort_cycle[11] - start_cycle[11] > limit + 2) begin
      fail($sformatf(
           "watchdog fired after %0d cycles, limit %0d", abort_cycle[11] - start_cycle[11], limit));
    end
    if (start_count[11] != 2) fail("job not retried once");

    plan.hang_mask = 3;
    desc = make_desc(12, MODE_LOCAL, 1, 0, 64, 64, -4, 40);
    submit(desc, plan);
    wait_completions(2);
    if (start_count[12] != 2) fail("second watchdog expiry retried again");
    wait_cycles(50);
    check_all();

    // one stop per expiry, and each expiry logged
    if (stop_count[0] != 3) fail($sformatf("%0d stops on slot 0, expected 3", stop_count[0]));
    reg_expect(REG_RAS_LOG_COUNT, 32'h3, "watchdog entries");
    reg_expect(REG_RAS_LOG_W0, {16'd11, 4'd0, 4'd0, 4'(RAS_SRC_SCHED), 4'(RAS_WATCHDOG)},
               "first entry");
    reg_read(REG_IRQ_STATUS, value);
    if (!value[3] || irq !== 1'b1) fail("RAS interrupt not raised");
  endtask

  // failures and their single retry
  task automatic test_retry();
    plan_t plan;
    plan_t base;

    enable_host();
    base = default_plan();
    base.run_cycles = 60;

    plan = base;
    plan.poison_mask = 1;
    submit(make_desc(21), plan);
    plan = base;
    plan.link_mask = 1;
    submit(make_desc(22), plan);
    plan = base;
    plan.fetch_slverr_mask = 1;
    submit(make_desc(23), plan);
    plan = base;
    plan.fetch_decerr_mask = 1;
    submit(make_desc(24), plan);
    plan = base;
    plan.flush_slverr_mask = 1;
    submit(make_desc(25), plan);
    plan = base;
    plan.flush_decerr_mask = 1;
    submit(make_desc(26), plan);
    plan = base;
    plan.poison_mask = 3;
    submit(make_desc(27, MODE_GLOBAL, 0, 1), plan);
    plan = base;
    plan.fetch_slverr_mask = 1;
    plan.link_mask = 2;
    submit(make_desc(28, MODE_GLOBAL, 0, 1), plan);
    plan = base;
    plan.flush_slverr_mask = 3;
    submit(make_desc(29), plan);
    wait_completions(9);
    wait_cycles(50);
    check_all();
  endtask

  // completion fields for each kind of result
  task automatic test_results();
    plan_t plan;
    plan_t base;
    desc_t desc;
    int    count;

    enable_host();
    base  = default_plan();
    count = 0;

    submit(make_desc(31), base);
    plan = base;
    submit(make_desc(32, MODE_GLOBAL, 1), plan);
    plan = base;
    plan.tb_overflow = 1;
    submit(make_desc(33), plan);
    plan = base;
    plan.score = 0;
    submit(make_desc(34, MODE_LOCAL, 0, 0, 32, 32, -8, 24, 40), plan);
    plan = base;
    plan.words = 65;
    submit(make_desc(35), plan);
    plan = base;
    plan.words = 64;
    submit(make_desc(36), plan);
    plan = base;
    plan.score = -50;
    submit(make_desc(37, MODE_SEMI, 0, 1), plan);
    plan = base;
    plan.words = 70000;
    submit(make_desc(38, MODE_GLOBAL, 0, 0, 32, 32, -8, 24, 65535), plan);
    plan = base;
    plan.walk_cycles = 0;
    submit(make_desc(39, MODE_LOCAL, 0, 2), plan);
    plan = base;
    plan.score = 0;
    submit(make_desc(40, MODE_GLOBAL), plan);

    // adaptive end cells at NEG_INF
    plan = base;
    plan.score = int'(SCORE_NEG_INF);
    desc = band_desc(41, MODE_GLOBAL, 0, PES_PER_CORE, PES_PER_CORE + 5, -10, 40, 16);
    desc.score_only = 0;
    submit(desc, plan);
    submit(band_desc(42, MODE_SEMI, 1, 2 * PES_PER_CORE, 50, 30 - 2 * PES_PER_CORE, 40, 16), plan);
    plan.tb_overflow = 1;
    desc = band_desc(43, MODE_GLOBAL, 0, PES_PER_CORE, PES_PER_CORE + 5, -10, 40, 16);
    desc.score_only = 0;
    submit(desc, plan);
    wait_completions(13);
    wait_cycles(50);
    check_all();
    reg_expect(REG_PERF_JOBS, 32'd13, "jobs completed");
  endtask

  // drain blocks first-time dispatch but not a pending retry
  task automatic test_drain();
    plan_t plan;
    logic [31:0] value;
    longint retry_done;

    enable_host(0, 1);
    reg_write(REG_IRQ_ENABLE, 32'h10);
    plan = default_plan();
    plan.hang_mask = 1;
    plan.run_cycles = 100;
    submit(make_desc(41), plan);
    while (!start_count.exists(41)) @(posedge clk);
    reg_write(REG_CTRL, 32'h3);
    submit(make_desc(42), default_plan());
    reg_expect(REG_STATUS, 32'h2, "draining");

    wait_completions(1);
    retry_done = cycle;
    wait_cycles(10);
    if (start_count.exists(42)) fail("first-time job dispatched during drain");
    if (start_count[41] != 2) fail("retry not dispatched during drain");
    if (drain_done_pulses != 1) fail($sformatf("%0d drain done pulses", drain_done_pulses));
    if (drain_done_cycle < retry_done - 2) fail("drain done before the retry completed");
    reg_read(REG_IRQ_STATUS, value);
    if (!value[4]) fail("drain done interrupt not set");
    reg_read(REG_STATUS, value);
    if (value[1]) fail("still draining");

    reg_write(REG_CTRL, 32'h1);
    wait_completions(2);
    wait_cycles(50);
    check_all();
  endtask

  // abort by tag and of everything; committed jobs are left alone
  task automatic test_abort();
    plan_t plan;
    desc_t desc;
    cpl_t  entry;
    int    stops;

    enable_host(0, 1);
    plan = default_plan();
    plan.run_cycles = 3000;
    desc = make_desc(51, MODE_GLOBAL, 0, 0, 32, 32, -8, 24);
    desc.score_only = 1;
    submit(desc, plan);
    expected[51].status = STATUS_ABORTED;
    expected[51].score = 0;
    expected[51].query_end = 0;
    expected[51].target_end = 0;
    while (!start_count.exists(51)) @(posedge clk);
    wait_cycles(20);
    reg_write(REG_ABORT, 32'd51);
    wait_completions(1);
    if (start_count[51] != 1) fail("aborted job restarted");

    // finished jobs held by the completion writer: no watchdog, no abort
    cpl_ready_percent = 0;
    plan = default_plan();
    submit(make_desc(52), plan);
    submit(make_desc(53), plan);
    while (!(dma_bus.cpl_valid && dma_bus.cpl.tag == 52)) @(posedge clk);
    stops = stop_count[0] + stop_count[1];
    reg_write(REG_ABORT, 32'd52);
    reg_write(REG_ABORT, 32'd53);
    wait_cycles(2 * 32'(watchdog_limit(descs[53], 0, 1)));
    cpl_ready_percent = 100;
    wait_completions(3);
    wait_cycles(20);
    if (stop_count[0] + stop_count[1] != stops) fail("a finished job was stopped");
    reg_write(REG_ABORT, 32'd52);
    wait_cycles(50);
    if (cpl_order.size() != 3) fail("abort of a committed job completed it again");

    // abort all running jobs
    plan = default_plan();
    plan.run_cycles = 3000;
    for (int unsigned tag = 54; tag < 57; tag++) begin
      submit(make_desc(tag, MODE_GLOBAL, 1, 0, 32, 32, -8, 24), plan);
      expected[tag].status = STATUS_ABORTED;
      expected[tag].score = 0;
      expected[tag].query_end = 0;
      expected[tag].target_end = 0;
    end
    while (!start_count.exists(56)) @(posedge clk);
    reg_write(REG_ABORT_ALL, 32'h1);
    wait_completions(6);
    wait_cycles(50);
    check_all();
    entry = completions[51];
    if (entry.retried) fail("aborted job marked retried");
  endtask

  // isolation is applied between jobs only
  task automatic test_isolate();
    plan_t plan;
    plan_t short_plan;
    logic [31:0] value;
    ras_evt_t event_uncorr;

    enable_host();
    plan = default_plan();
    plan.run_cycles = 600;
    short_plan = default_plan();

    submit(make_desc(61, MODE_GLOBAL, 0, 2), plan);
    while (!start_count.exists(61)) @(posedge clk);
    reg_write(REG_RAS_ISOLATE, 32'h2);
    wait_cycles(20);
    reg_expect(REG_RAS_ISOLATED, 32'h0, "core busy");
    if (core_isolated[1]) fail("core isolated during its job");
    wait_completions(1);
    wait_cycles(10);
    reg_expect(REG_RAS_ISOLATED, 32'h2, "after the job");
    if (!core_isolated[1]) fail("job.isolated not set");

    submit(make_desc(62, MODE_GLOBAL, 0, 2), plan);
    submit(make_desc(63, MODE_GLOBAL, 0, 3), short_plan, 1);
    submit(make_desc(64, MODE_GLOBAL, 0, 1), plan);
    while (!start_count.exists(64)) @(posedge clk);
    if (start_first[62] != 2) fail($sformatf("group of four at %0d, expected 2", start_first[62]));
    if (start_first[64] != 6) fail($sformatf("group of two at %0d, expected 6", start_first[64]));

    // a second uncorrectable error in a core isolates it after its job
    event_uncorr = '{
        valid: 1'b1,
        kind: RAS_UNCORRECTED,
        source: RAS_SRC_TB_STORE,
        core: 4'd7,
        info: 16'h0
    };
    @(negedge clk);
    store_evt[7] = event_uncorr;
    @(negedge clk);
    store_evt[7] = '0;
    wait_cycles(5);
    if (ras_sts.isolate_request[7]) fail("first uncorrectable error requested isolation");
    @(negedge clk);
    store_evt[7] = event_uncorr;
    @(negedge clk);
    store_evt[7] = '0;
    wait_cycles(5);
    if (ras_sts.isolate_request[7]) fail("second error of the same job run requested isolation");
    @(negedge clk);
    test_run_start[7] = 1'b1;
    @(negedge clk);
    test_run_start[7] = 1'b0;
    store_evt[7] = event_uncorr;
    @(negedge clk);
    store_evt[7] = '0;
    wait_cycles(5);
    if (!ras_sts.isolate_request[7]) fail("error in a second job run did not request isolation");
    reg_expect(REG_RAS_ISOLATED, 32'h2, "core 7 still running");
    wait_completions(4);
    wait_cycles(10);
    reg_expect(REG_RAS_ISOLATED, 32'h82, "core 7 after its job");

    // host restores both
    reg_write(REG_RAS_ISOLATE, 32'h0);
    reg_write(REG_RAS_UNCORR, 32'h0);
    wait_cycles(10);
    reg_expect(REG_RAS_ISOLATED, 32'h0, "restored");
    submit(make_desc(65, MODE_GLOBAL, 0, 3), short_plan);
    wait_completions(5);
    wait_cycles(50);
    check_all();
  endtask

  // error log, counters and thresholds
  task automatic test_ras();
    logic [31:0] value;
    logic [31:0] stamp;
    logic [15:0] infos[$];
    ras_evt_t    evt;

    enable_host();
    reg_write(REG_IRQ_ENABLE, 32'h8);

    // three corrected and one uncorrectable in one cycle
    @(negedge clk);
    sbuf_evt = '{
        valid: 1'b1,
        kind: RAS_CORRECTED,
        source: RAS_SRC_SBUF,
        core: 4'd0,
        info: 16'h0101
    };
    store_evt[0] = '{
        valid: 1'b1,
        kind: RAS_CORRECTED,
        source: RAS_SRC_TB_STORE,
        core: 4'd0,
        info: 16'h0202
    };
    store_evt[1] = '{
        valid: 1'b1,
        kind: RAS_CORRECTED,
        source: RAS_SRC_TB_INDEX,
        core: 4'd1,
        info: 16'h0303
    };
    ring_evt[5] = '{
        valid: 1'b1,
        kind: RAS_UNCORRECTED,
        source: RAS_SRC_RING,
        core: 4'd5,
        info: 16'h0404
    };
    @(negedge clk);
    sbuf_evt = '0;
    store_evt = '0;
    ring_evt = '0;
    dma_evt = '{
        valid: 1'b1,
        kind: RAS_DMA_SLVERR,
        source: RAS_SRC_DMA,
        core: 4'd0,
        info: 16'h0505
    };
    @(negedge clk);
    dma_evt = '0;
    wait_cycles(10);
    reg_expect(REG_RAS_CORR, 32'd3, "corrected count");
    reg_expect(REG_RAS_UNCORR, 32'd1, "uncorrectable count");
    reg_expect(REG_RAS_LOG_COUNT, 32'd5, "log count");
    reg_read(REG_IRQ_STATUS, value);
    if (!value[3]) fail("RAS interrupt not set");

    // oldest first, same-cycle events in source order
    infos = '{16'h0101, 16'h0202, 16'h0303, 16'h0404, 16'h0505};
    foreach (infos[index]) begin
      logic [15:0] info;
      info = infos[index];
      reg_read(REG_RAS_LOG_W0, value);
      if (value[31:16] != info)
        fail($sformatf("log entry %0d info 0x%04h, expected 0x%04h", index, value[31:16], info));
      if (info == 16'h0404 && value[15:0] != {4'd0, 4'd5, 4'(RAS_SRC_RING), 4'(RAS_UNCORRECTED)}) begin
        fail($sformatf("log entry fields 0x%04h", value[15:0]));
      end
      reg_read(REG_RAS_LOG_W1, value);
      if (index > 0 && value < stamp) fail("stamps out of order");
      stamp = value;
      reg_write(REG_RAS_LOG_POP, 32'h0);
    end
    reg_expect(REG_RAS_LOG_COUNT, 32'd0, "log empty");
    reg_expect(REG_RAS_LOG_W0, 32'd0, "empty log reads 0");

    // overflow
    for (int index = 0; index < 20; index++) begin
      @(negedge clk);
      dma_evt = '{
          valid: 1'b1,
          kind: RAS_DMA_DECERR,
          source: RAS_SRC_DMA,
          core: 4'd0,
          info: 16'(index)
      };
      @(negedge clk);
      dma_evt = '0;
    end
    wait_cycles(5);
    reg_expect(REG_RAS_LOG_COUNT, 32'h110, "full with overflow");
    reg_read(REG_RAS_LOG_W0, value);
    if (value[31:16] != 16'd0) fail("oldest entry lost on overflow");
    reg_write(REG_RAS_LOG_POP, 32'h0);
    reg_expect(REG_RAS_LOG_COUNT, 32'h00F, "pop clears overflow");

    // counter clear
    reg_write(REG_RAS_CORR, 32'h0);
    reg_write(REG_RAS_UNCORR, 32'h0);
    reg_expect(REG_RAS_CORR, 32'd0);
    reg_expect(REG_RAS_UNCORR, 32'd0);

    // a location corrected again in one job run counts and logs once
    for (int index = 0; index < 15; index++) reg_write(REG_RAS_LOG_POP, 32'h0);
    reg_expect(REG_RAS_LOG_COUNT, 32'd0, "log emptied");
    evt = '{
        valid: 1'b1,
        kind: RAS_CORRECTED,
        source: RAS_SRC_TB_STORE,
        core: 4'd3,
        info: 16'h0777
    };
    for (int index = 0; index < 5; index++) begin
      @(negedge clk);
      store_evt[3] = evt;
      if (index % 2 == 1) begin
        @(negedge clk);
        store_evt[3] = '0;
      end
    end
    @(negedge clk);
    store_evt[3] = '0;
    evt.source = RAS_SRC_SBUF;
    evt.core = 4'd2;
    repeat (3) begin
      @(negedge clk);
      sbuf_evt = evt;
    end
    @(negedge clk);
    sbuf_evt = '0;
    wait_cycles(5);
    reg_expect(REG_RAS_CORR, 32'd2, "repeated locations");
    reg_expect(REG_RAS_LOG_COUNT, 32'd2, "repeated locations logged once");

    // the same location in another job run of the core counts again
    @(negedge clk);
    test_run_start[3] = 1'b1;
    @(negedge clk);
    test_run_start[3] = 1'b0;
    evt.source = RAS_SRC_TB_STORE;
    evt.core = 4'd3;
    store_evt[3] = evt;
    @(negedge clk);
    store_evt[3] = '0;
    @(negedge clk);
    evt.source = RAS_SRC_SBUF;
    evt.core   = 4'd2;
    sbuf_evt   = evt;
    @(negedge clk);
    sbuf_evt = '0;
    wait_cycles(5);
    reg_expect(REG_RAS_CORR, 32'd3, "new job run of core 3 only");
    reg_write(REG_RAS_CORR, 32'h0);
    for (int index = 0; index < 3; index++) reg_write(REG_RAS_LOG_POP, 32'h0);

    // corrected threshold per core, counted over distinct locations
    reg_write(REG_RAS_CORR_THRESH, 32'd2);
    evt = '{
        valid: 1'b1,
        kind: RAS_CORRECTED,
        source: RAS_SRC_TB_STORE,
        core: 4'd4,
        info: 16'h0
    };
    for (int index = 0; index < 3; index++) begin
      @(negedge clk);
      evt.info = 16'(index);
      store_evt[4] = evt;
      @(negedge clk);
      store_evt[4] = '0;
      wait_cycles(3);
      if (ras_sts.isolate_request[4] != (index == 2))
        fail($sformatf("threshold after %0d events", index + 1));
    end
    wait_cycles(5);
    reg_expect(REG_RAS_ISOLATED, 32'h10, "idle core isolated at once");
  endtask

  // a host abort while the group is being stopped for its retry
  task automatic test_abort_retry();
    plan_t plan;

    enable_host(0, 1);
    stop_latency = 200;
    plan = default_plan();
    plan.hang_mask = 1;
    submit(make_desc(71), plan);
    expected[71].status = STATUS_ABORTED;
    expected[71].retried = 1'b0;
    expected[71].score = 0;
    expected[71].query_start = 0;
    expected[71].query_end = 0;
    expected[71].target_start = 0;
    expected[71].target_end = 0;
    expected[71].cigar_words = 0;
    expected[71].cigar_first = 0;
    while (!abort_cycle.exists(71)) @(posedge clk);
    wait_cycles(20);
    reg_write(REG_ABORT, 32'd71);
    wait_completions(1);
    wait_cycles(300);
    if (start_count[71] != 1) fail("aborted job was retried");
    stop_latency = 4;
    submit(make_desc(72), default_plan());
    wait_completions(2);
    wait_cycles(20);
    check_all();
  endtask

  // random traffic: groups, failures, back-pressure, invalid descriptors
  task automatic test_random();
    int                 jobs;
    int unsigned        tag;
    logic        [31:0] value;

    enable_host(1, 16);
    cpl_ready_percent = 60;
    stale_events = 1;
    jobs = 120;
    for (int index = 0; index < jobs; index++) begin
      plan_t plan;
      desc_t desc;
      int    group_log2;
      int    roll;
      mode_e mode;

      tag = 1000 + index;
      group_log2 = $urandom_range($clog2(NUM_CORES));
      if ($urandom_range(3) != 0) group_log2 = $urandom_range(1);
      mode = mode_e'($urandom_range(2));
      desc = make_desc(tag, mode, $urandom_range(3) == 0, group_log2, 32, 32, -8, 24,
                       $urandom_range(100, 40));
      if ($urandom_range(19) == 0) desc.band_width = 0;
      plan = default_plan();
      plan.run_cycles = $urandom_range(250, 20);
      plan.walk_cycles = $urandom_range(30, 1);
      plan.words = $urandom_range(80, 1);
      plan.score = ($urandom_range(2) == 0) ? 0 : $urandom_range(600) - 100;
      plan.tb_overflow = ($urandom_range(9) == 0);
      plan.flush_delay = $urandom_range(40, 1);
      roll = $urandom_range(99);
      if (roll < 30) begin
        int mask;
        mask = (roll < 6) ? 3 : 1;
        case ($urandom_range(
            6
        ))
          0: plan.hang_mask = mask;
          1: plan.poison_mask = mask;
          2: plan.link_mask = mask;
          3: plan.fetch_slverr_mask = mask;
          4: plan.fetch_decerr_mask = mask;
          5: plan.flush_slverr_mask = mask;
          default: plan.flush_decerr_mask = mask;
        endcase
      end
      submit(desc, plan);
    end
    wait_completions(jobs);
    wait_cycles(100);
    check_all();
    reg_expect(REG_PERF_JOBS, 32'(jobs), "jobs completed");
    reg_read(REG_PERF_CYCLES_LO, value);
    if (value == 0 || 64'(value) > cycle) fail($sformatf("busy cycles %0d", value));
    reg_expect(REG_STATUS, 32'h1, "idle at the end");
  endtask

  // reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    plan_t plan;

    enable_host(1, 8);
    reg_write(REG_IRQ_ENABLE, 32'h1F);
    plan = default_plan();
    plan.run_cycles = 500;
    for (int unsigned tag = 81; tag < 89; tag++)
      submit(make_desc(tag, MODE_GLOBAL, 0, tag % 2), plan);
    while (cpl_order.size() < 2) @(posedge clk);
    wait_cycles(37);

    @(negedge clk);
    rst_n = 1'b0;
    desc_queue.delete();
    repeat (4) @(negedge clk);
    if (axil.awready || axil.wready || axil.arready || desc_bus.ready) fail("port open in reset");
    rst_n = 1'b1;
    u_axil.arvalid <= 1'b1;
    u_axil.araddr  <= REG_WDOG_SCALE;
    while (!axil.arready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    u_axil.arvalid <= 1'b0;
    while (!axil.rvalid) @(negedge clk);
    if (axil.rdata != 32'h2) fail($sformatf("first read after reset 0x%08h", axil.rdata));
    @(posedge clk);
    if (irq !== 1'b0) fail("irq after reset");

    reg_expect(REG_STATUS, 32'h1, "idle after reset");
    reg_expect(REG_CTRL, 32'h0, "disabled after reset");
    reg_expect(REG_PERF_JOBS, 32'h0, "jobs after reset");
    reg_expect(REG_RAS_LOG_COUNT, 32'h0, "log after reset");
    reg_expect(REG_IRQ_STATUS, 32'h0, "interrupts after reset");
    if (dma_bus.fetch_valid || dma_bus.cpl_valid || dma_bus.stop_valid || dma_bus.flush_valid) begin
      fail("DMA requests after reset");
    end
    if (|core_start) fail("core start after reset");

    expected.delete();
    completions.delete();
    completion_count.delete();
    cpl_order.delete();
    submit_index = '0;
    enable_host();
    for (int unsigned tag = 91; tag < 95; tag++)
      submit(make_desc(tag, MODE_GLOBAL, 0, 1), default_plan());
    wait_completions(4);
    wait_cycles(50);
    check_all();
  endtask

  // a retry that no healthy run can hold completes with its failure
  task automatic test_retry_refused();
    plan_t plan;

    enable_host();
    plan = default_plan();
    plan.run_cycles = 400;
    plan.poison_mask = 1;
    submit(make_desc(75, MODE_GLOBAL, 0, 3), plan);
    while (!start_count.exists(75)) @(posedge clk);
    reg_write(REG_RAS_ISOLATE, 32'h1);
    wait_completions(1);
    wait_cycles(20);
    if (start_count[75] != 1) fail("retry dispatched onto an isolated core");
    expected[75].retried = 1'b0;
    expected[75].status = STATUS_MEM_ERROR;
    expected[75].score = 0;
    expected[75].query_start = 0;
    expected[75].query_end = 0;
    expected[75].target_start = 0;
    expected[75].target_end = 0;
    expected[75].cigar_words = 0;
    expected[75].cigar_first = 0;
    reg_write(REG_RAS_ISOLATE, 32'h0);
    submit(make_desc(76, MODE_GLOBAL, 0, 3), default_plan());
    wait_completions(2);
    wait_cycles(20);
    check_all();
  endtask

  // link pairs as the RAS manager reports them, and the clears the host sends
  longint     link_down_rise   [MAX_CORES];
  longint     link_dead_rise   [MAX_CORES];
  core_mask_t link_down_seen;
  core_mask_t link_dead_seen;
  longint     link_clear_cycle;
  core_mask_t link_clear_bits;
  int         link_clear_pulses;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_down_seen = '0;
      link_dead_seen = '0;
      link_clear_bits = '0;
      link_clear_pulses = 0;
    end else begin
      for (int pair = 0; pair < MAX_CORES; pair++) begin
        if (ras_sts.link_down[pair] && !link_down_seen[pair]) link_down_rise[pair] = cycle;
        if (ras_sts.link_dead[pair] && !link_dead_seen[pair]) link_dead_rise[pair] = cycle;
      end
      link_down_seen = ras_sts.link_down;
      link_dead_seen = ras_sts.link_dead;
      if (cfg.link_clear != '0) begin
        link_clear_cycle = cycle;
        link_clear_bits = link_clear_bits | cfg.link_clear;
        link_clear_pulses++;
      end
    end
  end

  task automatic wait_dead(input int pair);
    int waited;
    waited = 0;
    while (!ras_sts.link_dead[pair] && waited < LINK_DEAD_CYCLES + 100) begin
      @(negedge clk);
      waited++;
    end
    if (!ras_sts.link_dead[pair]) fail($sformatf("pair %0d never went dead", pair));

    // the monitor samples on the next edge
    @(negedge clk);
  endtask

  task automatic wait_cycle(input longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // status and clear registers, the dead bound, and a clear racing it
  task automatic test_link_regs();
    logic       [31:0] build_bits;
    longint            start;
    longint            latency;
    longint            restart;
    longint            restart_first;

    build_bits = 32'((64'd1 << NUM_CORES) - 1);

    // the down mask follows the stops, and bits past the build read 0
    @(negedge clk);
    pair_down = '1;
    wait_cycles(3);
    reg_expect(REG_RAS_LINK_DOWN, build_bits, "every pair down");
    reg_write(REG_RAS_LINK_DOWN, 32'h0);
    reg_write(REG_RAS_LINK_DEAD, 32'hFFFF_FFFF);
    reg_expect(REG_RAS_LINK_DOWN, build_bits, "read-only");
    reg_expect(REG_RAS_LINK_DEAD, 32'h0, "not dead yet");
    @(negedge clk);
    pair_down = core_mask_t'(32'h0000_8005);
    wait_cycles(3);
    reg_expect(REG_RAS_LINK_DOWN, 32'h0000_8005 & build_bits, "pairs 0, 2 and 15");
    @(negedge clk);
    pair_down = '0;
    wait_cycles(3);
    reg_expect(REG_RAS_LINK_DOWN, 32'h0, "all up");

    // dead after LINK_DEAD_CYCLES down cycles in a row
    @(negedge clk);
    pair_down[1] = 1'b1;
    wait_dead(1);
    if (link_dead_rise[1] - link_down_rise[1] != LINK_DEAD_CYCLES) begin
      fail($sformatf("pair 1 dead %0d cycles after going down",
                     link_dead_rise[1] - link_down_rise[1]));
    end
    reg_expect(REG_RAS_LINK_DEAD, 32'h2, "pair 1 dead");

    // one cycle up restarts the count
    @(negedge clk);
    pair_down[0] = 1'b1;
    wait_cycles(3);
    wait_cycle(link_down_rise[0] + LINK_DEAD_CYCLES - 3);
    pair_down[0] = 1'b0;
    @(negedge clk);
    pair_down[0] = 1'b1;
    wait_cycles(10);
    if (ras_sts.link_dead[0]) fail("pair 0 dead across a cycle up");
    wait_dead(0);
    if (link_dead_rise[0] - link_down_rise[0] != LINK_DEAD_CYCLES) fail("pair 0 count not restarted");

    // a clear pulses once, only for the build's pairs and the bytes written
    reg_write(REG_RAS_LINK_CLEAR, 32'hFFFF_FFFF, 4'b0010);
    wait_cycles(3);
    if (link_clear_bits != core_mask_t'(32'h0000_FF00 & build_bits)) begin
      fail($sformatf("clear bits 0x%04h from byte 1", link_clear_bits));
    end
    link_clear_bits = '0;
    start = cycle;
    reg_write(REG_RAS_LINK_CLEAR, 32'h0000_0001);
    wait_cycles(3);
    latency = link_clear_cycle - start;
    if (link_clear_bits != core_mask_t'(1)) fail($sformatf("clear bits 0x%04h", link_clear_bits));
    reg_expect(REG_RAS_LINK_DEAD, 32'h2, "pair 0 cleared, pair 1 kept");
    reg_expect(REG_RAS_LINK_CLEAR, 32'h0, "write-only");
    link_clear_bits = '0;
    link_clear_pulses = 0;
    reg_write(REG_RAS_LINK_CLEAR, 32'hFFFF_FFFF);
    wait_cycles(3);
    if (link_clear_bits != core_mask_t'(build_bits) || link_clear_pulses != 1) begin
      fail($sformatf("clear of all pairs: bits 0x%04h in %0d pulses", link_clear_bits,
                     link_clear_pulses));
    end
    reg_expect(REG_RAS_LINK_DEAD, 32'h0, "all cleared");

    // a pair still down is dead again LINK_DEAD_CYCLES after its clear, also when the
    // clear meets the cycle that makes it dead
    @(negedge clk);
    pair_down = '0;
    wait_cycles(3);
    for (int offset = -3; offset <= 3; offset++) begin
      longint predicted;
      @(negedge clk);
      pair_down[2] = 1'b1;
      wait_cycles(3);
      predicted = link_down_rise[2] + LINK_DEAD_CYCLES;
      wait_cycle(predicted - latency + offset - 1);
      reg_write(REG_RAS_LINK_CLEAR, 32'h4);
      wait_cycles(3);
      if (ras_sts.link_dead[2]) fail($sformatf("clear at offset %0d lost", offset));
      wait_dead(2);
      restart = link_dead_rise[2] - link_clear_cycle;
      if (offset == -3) restart_first = restart;
      else if (restart != restart_first) begin
        fail($sformatf("clear at offset %0d: dead %0d cycles after it, %0d at offset -3", offset,
                       restart, restart_first));
      end
      @(negedge clk);
      pair_down[2] = 1'b0;
      reg_write(REG_RAS_LINK_CLEAR, 32'h4);
      wait_cycles(3);
    end
    if (restart_first < LINK_DEAD_CYCLES || restart_first > LINK_DEAD_CYCLES + 1) begin
      fail($sformatf("dead %0d cycles after a clear", restart_first));
    end
    @(negedge clk);
    pair_down = '0;
    reg_write(REG_RAS_LINK_CLEAR, 32'hFFFF);
    reg_expect(REG_RAS_LINK_DEAD, 32'h0, "clean at the end");
    reg_expect(REG_RAS_ISOLATED, 32'h0, "no core isolated by a link");
  endtask

  // down and dead pairs break runs for allocation
  task automatic test_link_alloc();
    plan_t  plan;
    plan_t  short_plan;
    longint release_cycle;

    enable_host();
    plan = default_plan();
    plan.run_cycles = 300;
    short_plan = default_plan();

    // pair 1 down: groups avoid it, and the whole ring waits for it
    @(negedge clk);
    pair_down[1] = 1'b1;
    wait_cycles(3);
    submit(make_desc(201, MODE_GLOBAL, 0, 2), plan);
    submit(make_desc(202, MODE_GLOBAL, 0, 1), plan);
    submit(make_desc(203, MODE_GLOBAL, 0, 1), short_plan);
    submit(make_desc(204, MODE_GLOBAL, 0, 3), short_plan);
    while (!start_count.exists(203)) @(posedge clk);
    if (start_first[201] != 2 || start_first[202] != 0 || start_first[203] != 6) begin
      fail($sformatf("groups at %0d %0d %0d, expected 2 0 6", start_first[201], start_first[202],
                     start_first[203]));
    end
    wait_completions(3);
    wait_cycles(100);
    if (start_count.exists(204)) fail("whole ring dispatched across a down pair");
    @(negedge clk);
    pair_down[1] = 1'b0;
    release_cycle = cycle;
    wait_completions(4);
    if (start_cycle[204] < release_cycle) fail("whole ring started before its pair came up");

    // dead pairs 2 and 7, then an isolated core: jobs that no run can hold get NO_CORES
    @(negedge clk);
    pair_down[2] = 1'b1;
    pair_down[7] = 1'b1;
    wait_dead(2);
    wait_dead(7);
    reg_expect(REG_RAS_LINK_DEAD, 32'h84, "pairs 2 and 7 dead");
    submit(make_desc(205, MODE_GLOBAL, 0, 3), short_plan, 1);
    submit(make_desc(206, MODE_GLOBAL, 0, 2), short_plan);
    wait_completions(6);
    if (start_first[206] != 3) fail($sformatf("group of four at %0d, expected 3", start_first[206]));
    reg_write(REG_RAS_ISOLATE, 32'h20);
    wait_cycles(10);
    submit(make_desc(207, MODE_GLOBAL, 0, 2), short_plan, 1);
    submit(make_desc(208, MODE_GLOBAL, 0, 1), short_plan);
    wait_completions(8);

    // up again but still dead until the host clears them
    @(negedge clk);
    pair_down = '0;
    reg_write(REG_RAS_ISOLATE, 32'h0);
    wait_cycles(10);
    submit(make_desc(209, MODE_GLOBAL, 0, 3), short_plan, 1);
    wait_completions(9);
    reg_write(REG_RAS_LINK_CLEAR, 32'h84);
    reg_expect(REG_RAS_LINK_DEAD, 32'h0, "cleared");
    submit(make_desc(210, MODE_GLOBAL, 0, 3), short_plan);
    wait_completions(10);
    wait_cycles(50);
    check_all();
    reg_expect(REG_RAS_ISOLATED, 32'h0, "no core isolated by a link");
  endtask

  // link failures retry once, away from the pair or never as good
  task automatic test_link_retry();
    plan_t plan;
    plan_t base;

    enable_host(7, 4096);
    base = default_plan();
    base.run_cycles = 200;

    // the pair under a two-core job goes down during its run
    plan = base;
    plan.link_mask = 1;
    submit(make_desc(211, MODE_GLOBAL, 0, 1), plan);
    while (!start_count.exists(211)) @(posedge clk);
    @(negedge clk);
    pair_down[0] = 1'b1;
    wait_completions(1);
    if (start_count[211] != 2 || start_first[211] != 1) begin
      fail($sformatf("retry %0d at core %0d, expected at core 1", start_count[211],
                     start_first[211]));
    end
    @(negedge clk);
    pair_down[0] = 1'b0;

    // two link failures complete with LINK_ERROR
    plan = base;
    plan.link_mask = 3;
    submit(make_desc(212), plan);
    wait_completions(2);

    // a pair going down in the cycle of dispatch
    plan = base;
    plan.link_mask = 1;
    submit(make_desc(213, MODE_GLOBAL, 0, 2), plan);
    @(posedge clk iff u_sched.dispatch);
    pair_down[1] = 1'b1;
    wait_completions(3);
    if (start_count[213] != 2 || start_first[213] != 2) begin
      fail($sformatf("raced job started %0d times, retry at core %0d, expected at core 2",
                     start_count[213], start_first[213]));
    end
    @(negedge clk);
    pair_down[1] = 1'b0;

    // a retry that only a dead pair keeps off completes with its first failure
    plan = base;
    plan.run_cycles = 2 * (LINK_DEAD_CYCLES + 200);
    plan.link_mask = 1;
    submit(make_desc(214, MODE_GLOBAL, 0, 3), plan);
    expected[214].status = STATUS_LINK_ERROR;
    expected[214].retried = 1'b0;
    expected[214].score = 0;
    expected[214].query_start = 0;
    expected[214].query_end = 0;
    expected[214].target_start = 0;
    expected[214].target_end = 0;
    expected[214].cigar_words = 0;
    expected[214].cigar_first = 0;
    while (!start_count.exists(214)) @(posedge clk);
    @(negedge clk);
    pair_down[5] = 1'b1;
    wait_completions(4);
    if (start_count[214] != 1) fail("retry dispatched across a dead pair");
    @(negedge clk);
    pair_down[5] = 1'b0;
    reg_write(REG_RAS_LINK_CLEAR, 32'h20);
    submit(make_desc(215, MODE_GLOBAL, 0, 3), base);
    wait_completions(5);
    wait_cycles(50);
    check_all();
    reg_expect(REG_RAS_ISOLATED, 32'h0, "no core isolated by a link");
  endtask

  // link failures are logged once per pair and run
  function automatic ras_evt_t link_fail_evt(input int core, input int direction, input int slot,
                                             input int epoch, input int pair);
    ras_evt_t evt;
    evt = '0;
    evt.valid = 1'b1;
    evt.kind = RAS_LINK_FAIL;
    evt.source = RAS_SRC_RING;
    evt.core = core_id_t'(core);
    evt.info = {4'(pair), 2'd0, 2'(epoch), 4'(slot), 3'd0, 1'(direction)};
    return evt;
  endfunction

  task automatic link_events(input ras_evt_t first, input ras_evt_t second = '0);
    @(negedge clk);
    ring_evt[first.core] = first;
    if (second.valid) ring_evt[second.core] = second;
    @(negedge clk);
    ring_evt = '0;
    wait_cycles(8);
  endtask

  task automatic expect_log(input ras_evt_t evt, input string what);
    reg_expect(REG_RAS_LOG_W0, {evt.info, 4'd0, evt.core, 4'(evt.source), 4'(evt.kind)}, what);
    reg_write(REG_RAS_LOG_POP, 32'h0);
  endtask

  task automatic test_link_log();
    ras_evt_t    first;
    ras_evt_t    other_end;
    ras_evt_t    crc;
    logic [31:0] value;

    enable_host();

    // both ends of pair 2 report one run in the same cycle
    first = link_fail_evt(2, 0, 1, 3, 2);
    other_end = link_fail_evt(3, 1, 1, 3, 2);
    link_events(first, other_end);
    reg_expect(REG_RAS_LOG_COUNT, 32'd1, "one entry for both ends");
    expect_log(first, "lower source kept");
    reg_write(REG_IRQ_STATUS, 32'h8);

    // the same run again is dropped before the log and the interrupt
    link_events(other_end);
    link_events(first);
    reg_expect(REG_RAS_LOG_COUNT, 32'd0, "repeat dropped");
    reg_read(REG_IRQ_STATUS, value);
    if (value[3]) fail("dropped link failure raised the ras interrupt");

    // a new epoch on the pair, and the old run on another pair, are logged
    link_events(link_fail_evt(2, 0, 1, 0, 2), link_fail_evt(5, 0, 1, 3, 5));
    reg_expect(REG_RAS_LOG_COUNT, 32'd2, "new epoch and other pair");
    expect_log(link_fail_evt(2, 0, 1, 0, 2), "new epoch");
    expect_log(link_fail_evt(5, 0, 1, 3, 5), "other pair");

    // only the last logged run of a pair is remembered, and a slot is part of the run
    link_events(other_end);
    link_events(link_fail_evt(2, 0, 4, 3, 2));
    reg_expect(REG_RAS_LOG_COUNT, 32'd2, "earlier run and other slot");
    expect_log(other_end, "earlier run");
    expect_log(link_fail_evt(2, 0, 4, 3, 2), "other slot");

    // one run failing on two pairs in one cycle is logged for each pair
    link_events(link_fail_evt(3, 0, 0, 0, 3), link_fail_evt(6, 1, 0, 0, 5));
    reg_expect(REG_RAS_LOG_COUNT, 32'd2, "one run on two pairs");
    expect_log(link_fail_evt(3, 0, 0, 0, 3), "first pair");
    expect_log(link_fail_evt(6, 1, 0, 0, 5), "second pair");

    // CRC events are never filtered
    crc = '{valid: 1'b1, kind: RAS_LINK_CRC, source: RAS_SRC_RING, core: 4'd4, info: 16'h0001};
    link_events(crc);
    link_events(crc);
    reg_expect(REG_RAS_LOG_COUNT, 32'd2, "CRC events");

    // link events count nothing and isolate no core
    reg_expect(REG_RAS_CORR, 32'd0);
    reg_expect(REG_RAS_UNCORR, 32'd0);
    if (ras_sts.isolate_request != '0) fail("link failure requested isolation");
    reg_expect(REG_RAS_ISOLATED, 32'h0, "no core isolated by a link");
  endtask

  // the split counter on its own, with steps large enough to carry often
  logic        probe_clear;
  logic        probe_freeze;
  logic [31:0] probe_step;
  logic [31:0] probe_lo;
  logic [31:0] probe_hi;

  msw_host_counter #(
      .STEP_W(32)
  ) u_counter_probe (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (probe_clear),
      .freeze  (probe_freeze),
      .step    (probe_step),
      .value_lo(probe_lo),
      .value_hi(probe_hi)
  );

  task automatic test_counter();
    longint unsigned model;
    model = 0;
    for (int index = 0; index < 2000; index++) begin
      @(negedge clk);
      if ({probe_hi, probe_lo} != model) begin
        fail($sformatf("counter 0x%016h, expected 0x%016h", {probe_hi, probe_lo}, model));
        break;
      end
      probe_freeze = ($urandom_range(7) == 0);
      probe_clear  = ($urandom_range(199) == 0);
      probe_step   = $urandom();
      if (probe_clear) model = 0;
      else if (!probe_freeze) model += probe_step;
    end
    @(negedge clk);
    probe_clear  = 1'b0;
    probe_freeze = 1'b0;
    probe_step   = '0;
  endtask

  // a retry that waits for cores can still be aborted by the host
  task automatic test_abort_waiting();
    plan_t plan;
    plan_t long_plan;

    enable_host();
    plan = default_plan();
    plan.run_cycles = 200;
    plan.poison_mask = 1;
    long_plan = default_plan();
    long_plan.run_cycles = 2000;
    submit(make_desc(77, MODE_GLOBAL, 0, 1), plan);
    submit(make_desc(78, MODE_GLOBAL, 0, 2), long_plan);
    submit(make_desc(79, MODE_GLOBAL, 0, 1), long_plan);
    while (!start_count.exists(79)) @(posedge clk);
    reg_write(REG_RAS_ISOLATE, 32'h2);
    while (!abort_cycle.exists(77)) @(posedge clk);
    wait_cycles(100);
    if (cpl_order.size() != 0) fail("a job completed early");
    reg_write(REG_ABORT, 32'd77);
    wait_completions(1);
    if (cpl_order[0].tag != 77) fail("the waiting retry did not complete first");
    if (start_count[77] != 1) fail("aborted retry dispatched");
    expected[77] = '0;
    expected[77].tag = 77;
    expected[77].status = STATUS_ABORTED;
    expected[77].desc_index = 16'd0;
    wait_completions(3);
    wait_cycles(20);
    check_all();
  endtask

  // aborts of a job that walks and of one that waits for its flushed report, whose late
  // report must be dropped
  function automatic void expect_aborted(input int unsigned tag);
    expected[tag] = '0;
    expected[tag].tag = tag;
    expected[tag].status = STATUS_ABORTED;
    expected[tag].desc_index = submit_index - 1'b1;
  endfunction

  task automatic abort_when(input int unsigned tag, input int delay);
    while (!start_count.exists(tag)) @(posedge clk);
    while (cycle < start_cycle[tag] + delay) @(posedge clk);
    reg_write(REG_ABORT, tag);
    wait_completions(cpl_order.size() + 1);
    if (start_count[tag] != 1) fail($sformatf("aborted job %0d restarted", tag));
  endtask

  // slots waiting in their flush request, and host aborts that landed there
  logic [NUM_CORES-1:0] flushing;
  int                   aborted_flushing = 0;

  for (genvar slot = 0; slot < NUM_CORES; slot++) begin : gen_flushing
    assign flushing[slot] = (u_sched.gen_slot[slot].u_slot.state == msw_sched_pkg::SLOT_FLUSH);

    clocking abort_cb @(posedge clk);
      input waiting = flushing[slot];
      input host_abort = u_sched.gen_slot[slot].u_slot.host_abort;
    endclocking

    always @(abort_cb) if (abort_cb.waiting && abort_cb.host_abort) aborted_flushing++;
  end

  task automatic test_abort_phases();
    plan_t plan;

    enable_host();
    plan = default_plan();
    plan.walk_cycles = 1500;
    submit(make_desc(81), plan);
    expect_aborted(81);
    abort_when(81, plan.run_cycles + 300);

    plan = default_plan();
    plan.flush_delay = 1500;
    submit(make_desc(82), plan);
    expect_aborted(82);
    abort_when(82, plan.run_cycles + plan.walk_cycles + 300);

    submit(make_desc(83), default_plan());
    wait_completions(3);
    wait_cycles(2000);
    if (cpl_order.size() != 3) fail("the late flushed report of an aborted run completed a job");

    // The DMA takes a flush request at once, so a slot asks for its flush for more than a
    // cycle only behind another slot's flush. Job 84's flush is held in the request
    // register while job 86 walks, so job 86 waits in its flush request for the abort. The
    // hold changes by nonblocking writes, because the scheduler reads it on the same edge.
    flush_hold <= 1'b1;
    plan = default_plan();
    submit(make_desc(84), plan);
    plan.walk_cycles = 200;
    submit(make_desc(86), plan);
    expect_aborted(86);
    while (!start_count.exists(86)) @(posedge clk);
    while (!flushing[start_first[86]] && cycle < start_cycle[86] + 5000) @(posedge clk);
    if (!flushing[start_first[86]]) fail("job 86 never waited in its flush request");
    abort_when(86, 0);
    if (aborted_flushing == 0) fail("the abort of job 86 did not land in its flush request");
    flush_hold <= 1'b0;
    wait_completions(5);
    check_all();
  endtask

  // a walk that outlasts the watchdog, in both runs of the job
  task automatic test_wdog_walk();
    plan_t plan;

    enable_host(0, 1);
    plan = default_plan();
    plan.walk_cycles = 3000;
    submit(make_desc(85), plan);
    expected[85] = '0;
    expected[85].tag = 85;
    expected[85].status = STATUS_WATCHDOG;
    expected[85].retried = 1'b1;
    expected[85].desc_index = submit_index - 1'b1;
    wait_completions(1);
    if (start_count[85] != 2) fail($sformatf("job started %0d times", start_count[85]));
    wait_cycles(20);
    check_all();
  endtask

  // adaptive descriptors at the shift limit and at both ends of the reach of pass 1
  function automatic desc_t band_desc(
      input int unsigned tag, input mode_e mode, input int group_log2, input int query_len,
      input int target_len, input int band_lo, input int band_width, input int shift);
    desc_t desc;
    desc = make_desc(tag, mode, 1, group_log2, query_len, target_len, band_lo, band_width);
    desc.band_shift = band_shift_t'(shift);
    return desc;
  endfunction

  task automatic add_reach_cases(inout case_t cases[$], inout int unsigned tag, input mode_e mode,
                                 input int group_log2, input int query_len, input int target_len,
                                 input int band_width, input int shift);
    int rows;
    int passes;
    int step;
    int low;
    int high;
    int span;
    desc_t desc;
    rows = (1 << group_log2) * PES_PER_CORE;
    passes = (query_len + rows - 1) / rows;
    step = (shift < band_width / 2) ? shift : band_width / 2;
    span = (passes > 2) ? step * (passes - 2) : 0;
    high = target_len - query_len + span;
    low = ((mode == MODE_GLOBAL) ? target_len - query_len - band_width + 1 :
        2 - query_len - band_width) - span;
    desc = band_desc(tag++, mode, group_log2, query_len, target_len, low, band_width, shift);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, mode, group_log2, query_len, target_len, low - 1, band_width, shift);
    cases.push_back('{desc, 1, 0});
    desc = band_desc(tag++, mode, group_log2, query_len, target_len, high, band_width, shift);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, mode, group_log2, query_len, target_len, high + 1, band_width, shift);
    cases.push_back('{desc, 1, 0});
  endtask

  task automatic run_cases(input case_t cases[$]);
    plan_t plan;
    int    first;
    plan  = default_plan();
    first = cpl_order.size();
    foreach (cases[index]) begin
      if (desc_invalid(cases[index].desc) != cases[index].invalid) begin
        fail($sformatf("bench rule disagrees on case %0d (tag %0d)", index, cases[index].desc.tag));
      end
      submit(cases[index].desc, plan, cases[index].no_cores);
    end
    wait_completions(first + cases.size());
    wait_cycles(50);
    check_all();
    foreach (cases[index]) begin
      if ((cases[index].invalid || cases[index].no_cores) && start_count.exists(
              cases[index].desc.tag
          )) begin
        fail($sformatf("tag %0d started", cases[index].desc.tag));
      end
    end
  endtask

  task automatic test_band_invalid();
    case_t       cases[$];
    desc_t       desc;
    int unsigned tag;
    int          rows;

    enable_host();
    tag  = 300;
    rows = PES_PER_CORE;

    // the shift limit
    desc = band_desc(tag++, MODE_GLOBAL, 0, 32, 32, -8, 24, 64);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, MODE_GLOBAL, 0, 32, 32, -8, 24, 65);
    cases.push_back('{desc, 1, 0});
    desc = band_desc(tag++, MODE_LOCAL, 0, 32, 32, -8, 24, 127);
    cases.push_back('{desc, 1, 0});

    // pass 1 at both ends of its reach and just outside, for 1, 2, 3 and many passes
    for (int index = 0; index < 2; index++) begin
      mode_e mode;
      mode = (index == 0) ? MODE_GLOBAL : MODE_SEMI;
      add_reach_cases(cases, tag, mode, 0, rows, rows + 10, 24, 8);
      add_reach_cases(cases, tag, mode, 0, 2 * rows, 2 * rows + 10, 24, 8);
      add_reach_cases(cases, tag, mode, 0, 2 * rows + 1, 2 * rows - 30, 24, 8);
      add_reach_cases(cases, tag, mode, 0, 40 * rows, 40 * rows + 300, 24, 8);
      add_reach_cases(cases, tag, mode, 0, 40 * rows, 40 * rows - 500, 24, 64);
      add_reach_cases(cases, tag, mode, 1, 7 * rows, 7 * rows, 31, 5);
      add_reach_cases(cases, tag, mode, 2, 8192, 8192 - 3000, 2048, 64);
      add_reach_cases(cases, tag, mode, 0, 4000, 300, 64, 64);
      // W = 1 leaves no step, so the static rule holds
      add_reach_cases(cases, tag, mode, 0, 40 * rows, 40 * rows + 3, 1, 64);
    end

    // local mode keeps the static rule whatever the shift
    desc = band_desc(tag++, MODE_LOCAL, 0, 5, 10, 9, 3, 64);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, MODE_LOCAL, 0, 5, 10, 10, 3, 64);
    cases.push_back('{desc, 1, 0});
    desc = band_desc(tag++, MODE_LOCAL, 0, 5 * rows, 10, -5 * rows - 1, 3, 64);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, MODE_LOCAL, 0, 5 * rows, 10, -5 * rows - 2, 3, 64);
    cases.push_back('{desc, 1, 0});

    run_cases(cases);
    $display("%0d descriptors, %0d starts with their context checked", cases.size(), ctx_checks);
  endtask

  // the context of adaptive jobs of every mode, pass count and group size
  task automatic test_band_ctx();
    case_t       cases[$];
    desc_t       desc;
    int unsigned tag;
    int          rows;

    enable_host();
    tag  = 400;
    rows = PES_PER_CORE;
    for (int group_log2 = 0; (1 << group_log2) <= NUM_CORES && group_log2 <= 3; group_log2++) begin
      int group_rows;
      group_rows = rows << group_log2;
      for (int index = 0; index < 2; index++) begin
        int shift;
        shift = (index == 0) ? 16 : 64;
        desc =
            band_desc(tag++, MODE_GLOBAL, group_log2, group_rows, group_rows + 5, -10, 40, shift);
        cases.push_back('{desc, 0, 0});
        desc = band_desc(tag++, MODE_SEMI, group_log2, 2 * group_rows, 50, 50 - 2 * group_rows - 20,
                         40, shift);
        cases.push_back('{desc, 0, 0});
        desc = band_desc(tag++, MODE_GLOBAL, group_log2, 3 * group_rows, 3 * group_rows + 40, 0, 64,
                         shift);
        cases.push_back('{desc, 0, 0});
        desc = band_desc(tag++, MODE_SEMI, group_log2, 9 * group_rows, 200, 200 - 9 * group_rows,
                         33, shift);
        cases.push_back('{desc, 0, 0});
        desc = band_desc(tag++, MODE_LOCAL, group_log2, 9 * group_rows, 200, -100, 33, shift);
        cases.push_back('{desc, 0, 0});
      end
    end

    // the widest reach: 1,024 passes of one core at 16 PEs, or the longest query elsewhere
    desc = band_desc(tag++, MODE_GLOBAL, 0, 16384, 32768, -10, 2048, 64);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, MODE_SEMI, 0, 16384, 100, -100, 2048, 64);
    cases.push_back('{desc, 0, 0});
    desc = band_desc(tag++, MODE_GLOBAL, 0, 16384, 16384, 0, 7, 64);
    cases.push_back('{desc, 0, 0});

    // a static job beside them
    desc = band_desc(tag++, MODE_GLOBAL, 0, 3 * rows, 3 * rows, -8, 24, 0);
    cases.push_back('{desc, 0, 0});

    run_cases(cases);
    if (ctx_checks != starts_expected(cases)) begin
      fail($sformatf("%0d starts checked, expected %0d", ctx_checks, starts_expected(cases)));
    end
    $display("%0d starts with their context checked", ctx_checks);
  endtask

  function automatic int starts_expected(input case_t cases[$]);
    int count;
    count = 0;
    foreach (cases[index]) begin
      if (!cases[index].invalid && !cases[index].no_cores)
        count += 1 << cases[index].desc.group_log2;
    end
    return count;
  endfunction

  // the step lengthens the pass and so the watchdog limit
  task automatic test_band_wdog();
    plan_t  plan;
    desc_t  jobs  [$];
    longint limit;
    longint taken;

    enable_host(1, 3);
    plan = default_plan();
    plan.hang_mask = 1;
    plan.band_count = 3;
    jobs.push_back(band_desc(501, MODE_GLOBAL, 0, 100, 110, -2, 24, 8));
    jobs.push_back(band_desc(502, MODE_GLOBAL, 0, 100, 110, -2, 40, 64));
    jobs.push_back(band_desc(503, MODE_SEMI, 1, 300, 200, -120, 24, 64));
    jobs.push_back(band_desc(504, MODE_LOCAL, 0, 100, 110, -2, 250, 64));
    foreach (jobs[index]) begin
      submit(jobs[index], plan);
      wait_completions(index + 1);
      limit = watchdog_limit(jobs[index], 1, 3);
      taken = abort_cycle[jobs[index].tag] - start_cycle[jobs[index].tag];
      if (taken < limit - 2 || taken > limit + 2) begin
        fail($sformatf(
             "tag %0d: watchdog fired after %0d cycles, limit %0d", jobs[index].tag, taken, limit));
      end
      if (start_count[jobs[index].tag] != 2)
        fail($sformatf("tag %0d not retried once", jobs[index].tag));
    end
    if (period_of(
            jobs[0]
        ) != 2 * PES_PER_CORE + 48 + 8 || period_of(
            jobs[1]
        ) != 2 * PES_PER_CORE + 48 + 20 || period_of(
            jobs[3]
        ) != 250) begin
      fail("bench periods disagree with T = max(W, 2N + R + D)");
    end
    wait_cycles(50);
    check_all();
  endtask

  // decisions relayed to every core of their group, in order, and never across a restart
  task automatic test_band_relay();
    plan_t       plan;
    plan_t       base;
    desc_t       desc;
    longint      limit;
    int unsigned tag;
    int          count;

    enable_host(7, 4096);
    base = default_plan();
    base.run_cycles = 200;
    base.band_count = 20;
    base.band_first = 3;

    // groups side by side, decisions back to back and spread out
    tag = 600;
    count = 0;
    for (int group_log2 = 0; (1 << group_log2) <= NUM_CORES; group_log2++) begin
      for (int gap = 1; gap <= 9; gap += 4) begin
        plan = base;
        plan.band_gap = gap;
        submit(band_desc(tag++, MODE_GLOBAL, group_log2, 32, 32, -8, 24, 16), plan);
        count++;
      end
    end
    wait_completions(count);
    wait_cycles(20);
    for (int unsigned job = 600; job < tag; job++) begin
      int want;
      want = plans[job].band_count << descs[job].group_log2;
      if (!band_pulses.exists(job) || band_pulses[job] != want) begin
        fail($sformatf(
             "tag %0d: %0d offsets relayed, expected %0d",
             job,
             band_pulses.exists(
                 job
             ) ? band_pulses[job] : 0,
             want
             ));
      end
    end

    // runs that fail while they decide, each followed by its retry, and late events
    // of the failed run that must be dropped
    stale_events = 1;
    stale_band = 1;
    plan = base;
    plan.run_cycles = 400;
    plan.band_gap = 7;
    plan.band_count = 40;
    plan.link_mask = 1;
    submit(band_desc(tag++, MODE_GLOBAL, 1, 32, 32, -8, 24, 16), plan);
    plan.run_cycles = 200;
    plan.link_mask = 0;
    plan.poison_mask = 1;
    plan.band_gap = 1;
    plan.band_first = 90;
    submit(band_desc(tag++, MODE_SEMI, 0, 32, 32, -8, 24, 16), plan);
    wait_completions(count + 2);
    count += 2;

    // watchdog expiries in mid-job, on the run and on its retry
    enable_host(0, 1);
    desc = band_desc(tag, MODE_GLOBAL, 2, 32, 32, -8, 24, 16);
    limit = watchdog_limit(desc, 0, 1);
    plan = base;
    plan.run_cycles = 2 * int'(limit) + 10;
    plan.band_gap = 2;
    plan.band_count = int'(limit);
    plan.hang_mask = 3;
    submit(desc, plan);
    wait_completions(++count);
    if (abort_cycle[tag] - start_cycle[tag] > limit + 2)
      fail("watchdog did not stop the decisions");
    tag++;

    // a host abort while decisions arrive every cycle
    plan = base;
    plan.run_cycles = 3000;
    plan.band_gap = 1;
    plan.band_count = 2000;
    submit(band_desc(tag, MODE_GLOBAL, 1, 32, 32, -8, 24, 16), plan);
    expected[tag].status = STATUS_ABORTED;
    expected[tag].score = 0;
    expected[tag].query_end = 0;
    expected[tag].target_end = 0;
    while (!start_count.exists(tag)) @(posedge clk);
    wait_cycles(30);
    reg_write(REG_ABORT, 32'(tag));
    wait_completions(++count);
    wait_cycles(50);
    stale_events = 0;
    stale_band   = 0;
    check_all();
    for (int unsigned job = tag - 3; job <= tag; job++) begin
      if (!band_pulses.exists(job)) fail($sformatf("tag %0d relayed no offset", job));
    end
    if (band_dropped == 0 || stale_band_sent == 0) begin
      fail($sformatf(
           "%0d offsets cut off by an abort and %0d late events, expected some of each",
           band_dropped,
           stale_band_sent
           ));
    end
    $display("%0d offsets relayed, %0d cut off by an abort, %0d late events of failed runs",
             band_relayed, band_dropped, stale_band_sent);
  endtask

  task automatic run_test(input string name);
    case (name)
      "regs": test_regs();
      "perf": test_perf();
      "invalid": test_invalid();
      "alloc": test_alloc();
      "wdog": test_wdog();
      "retry": test_retry();
      "results": test_results();
      "drain": test_drain();
      "abort": test_abort();
      "isolate": test_isolate();
      "ras": test_ras();
      "abort_retry": test_abort_retry();
      "random": test_random();
      "reset": test_reset();
      "retry_refused": test_retry_refused();
      "counter": test_counter();
      "abort_waiting": test_abort_waiting();
      "abort_phases": test_abort_phases();
      "wdog_walk": test_wdog_walk();
      "link_ras": begin
        test_link_regs();
        test_link_log();
      end
      "link_alloc": test_link_alloc();
      "link_retry": test_link_retry();
      "band_invalid": test_band_invalid();
      "band_ctx": test_band_ctx();
      "band_wdog": test_band_wdog();
      "band_relay": test_band_relay();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // stimulus defaults
  initial begin
    sbuf_evt = '0;
    dma_evt = '0;
    store_evt = '0;
    ring_evt = '0;
    perf_cells = '0;
    perf_active = '0;
    dma_busy_hold = 1'b0;
    stale_events = 1'b0;
    stale_band = 1'b0;
    band_relayed = 0;
    band_dropped = 0;
    stale_band_sent = 0;
    ctx_checks = 0;
    probe_clear = 1'b0;
    probe_freeze = 1'b0;
    probe_step = '0;
    dma_sts_drive = '0;
    race_pulse = 1'b0;
    submit_index = '0;
    desc_bus.valid = 1'b0;
    desc_bus.desc = '0;
    desc_bus.index = '0;
    dma_bus.fail_valid = 1'b0;
    dma_bus.flushed_valid = 1'b0;
    dma_bus.stop_done = 1'b0;
    dma_bus.cpl_ready = 1'b0;
    foreach (stop_count[slot]) stop_count[slot] = 0;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    rst_n = 1'b0;
    reset_dut();
    run_test(test_name);
    wait_cycles(20);
    errors += u_axil.errors;
    if (errors == 0) begin
      $display("TEST %s PASS", report_name);
    end else begin
      $display("TEST %s FAIL %0d errors", report_name, errors);
      $fatal(1, "test %s failed", test_name);
    end
    $finish;
  end

  initial begin
    #(64'd10 * TIMEOUT_CYCLES * 10);
    $display("TEST %s FAIL timeout", report_name);
    $fatal(1, "timeout");
  end

endmodule
