module tb_pass_result
  import msw_pkg::*;
  import msw_wave_pkg::*;
#(
    parameter int PES   = 16,
    parameter int CORES = 4
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int MAX_PASSES = 8;
  localparam int LINK_DEPTH = 6;
  localparam int WATCHDOG = 20000;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  logic                       start;
  logic                       clear;
  job_ctx_t                   ctx             [CORES];
  logic                       active          [CORES];
  logic                       drain           [CORES];
  logic                       reduce_start    [CORES];
  pe_best_t                   best            [CORES];
  logic        [PES_LOG2-1:0] best_index      [CORES];
  logic                       tb_overflow     [CORES];
  qlen_t                      lost_row        [CORES];
  logic                       sum_valid       [CORES];
  logic                       sum_ready       [CORES];
  zdrop_sum_t                 sum             [CORES];
  pass_t                      rows_sent       [CORES];
  logic                       flit_sum_valid  [CORES];
  zdrop_sum_t                 flit_sum        [CORES];
  logic                       ring_valid      [CORES];
  logic                       ring_ready      [CORES];
  logic                       row_tx_valid    [CORES];
  logic                       row_tx_ready    [CORES];
  row_flit_t                  row_tx_flit     [CORES];
  logic                       band_evt_pending[CORES];
  band_off_t                  band_evt_lo     [CORES];
  logic                       band_evt_taken  [CORES];
  logic                       evt_valid       [CORES];
  core_evt_t                  evt             [CORES];
  logic                       walk_start_valid[CORES];
  walk_start_t                walk_start      [CORES];
  logic                       reduce_done     [CORES];

  msw_flit_stream_if cw_tx[CORES] ();
  msw_flit_stream_if cw_rx[CORES] ();
  msw_pass_plan_if plan[CORES] ();

  // the job as the bench draws it
  int                     group;
  int                     last;
  int                     passes;
  int                     run_last;
  int                     drop_pass;
  int                     drop_core;
  int                     events;
  int                     mode;
  bit                     adaptive;
  bit                     score_only;
  bit                     running;
  int                     flits         [     CORES] [MAX_PASSES];
  zdrop_sum_t             summary       [     CORES] [MAX_PASSES];
  band_off_t              decision      [MAX_PASSES];
  bit                     relayed       [MAX_PASSES];
  bit                     received      [     CORES] [MAX_PASSES];
  int                     next_event;
  int                     next_summary  [     CORES];
  bit                     result_seen;
  bit                     walk_seen;
  bit                     core_done     [     CORES];
  core_evt_t              expect_evt;
  bit                     expect_walk;
  int                     errors = 0;
  int                     checks = 0;
  int                     drops = 0;
  int                     jobs_done = 0;
  int                     poison_core;
  int                     poisons_seen;
  int                     aborts = 0;
  logic       [CORES-1:0] tx_busy;
  string                  name;

  task automatic finish();
    $display("pass_result: %0d jobs, %0d dropped, %0d aborted, %0d checks", jobs_done, drops,
             aborts, checks);
    if (errors == 0 && checks != 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $display("TEST %s FAIL %0d mismatches", name, errors);
      $error("pass result test failed");
    end
    $finish;
  endtask

  task automatic fail(input string why);
    errors++;
    if (errors <= 20) $display("pass_result: job %0d: %s", jobs_done, why);
    if (errors == 100) finish();
  endtask

  for (genvar c = 0; c < CORES; c++) begin : gen_core
    assign plan[c].first_core = c == 0;
    assign plan[c].last_core = c == last;
    assign plan[c].rows_log2 = 5'(PES_LOG2 + $clog2(group));
    assign plan[c].core_row = row_t'(c * PES);
    assign plan[c].band_lo = row_t'(ctx[c].band_lo);
    assign plan[c].last_row = '0;
    assign plan[c].edge_col = '0;
    assign plan[c].region_base = '0;
    assign plan[c].step_begin = '0;
    assign plan[c].step_end = '0;
    assign plan[c].load_gate_step = '0;
    assign plan[c].edge_gate_step = '0;
    assign plan[c].load_gated = 1'b0;
    assign plan[c].ring_first_step = '0;
    assign plan[c].spill_total = '0;
    assign plan[c].boundary_col = '0;
    assign plan[c].boundary_count = '0;
    assign plan[c].boundary_h = '0;
    assign plan[c].column_h = '0;
    assign plan[c].column_pass_h = '0;
    assign plan[c].column_pass_step = '0;
    assign plan[c].edge_h = '0;

    msw_pass_result #(
        .PES(PES)
    ) u_result (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .start           (start && c < group),
        .active          (active[c]),
        .drain           (drain[c]),
        .reduce_start    (reduce_start[c]),
        .busy            (active[c]),
        .job             (ctx[c]),
        .core_id         (core_id_t'(c)),
        .plan            (plan[c]),
        .adaptive        (adaptive),
        .best            (best[c]),
        .best_index      (best_index[c]),
        .best_lo         ('0),
        .poisoned        (running && c == poison_core),
        .tb_overflow     (tb_overflow[c]),
        .lost_row        (lost_row[c]),
        .sum_valid       (sum_valid[c]),
        .sum_ready       (sum_ready[c]),
        .sum             (sum[c]),
        .rows_sent       (rows_sent[c]),
        .flit_sum_valid  (flit_sum_valid[c]),
        .flit_sum        (flit_sum[c]),
        .cw_rx           (cw_rx[c]),
        .cw_tx           (cw_tx[c]),
        .ring_valid      (ring_valid[c]),
        .ring_ready      (ring_ready[c]),
        .row_tx_valid    (row_tx_valid[c]),
        .row_tx_ready    (row_tx_ready[c]),
        .row_tx_flit     (row_tx_flit[c]),
        .band_evt_pending(band_evt_pending[c]),
        .band_evt_lo     (band_evt_lo[c]),
        .band_evt_taken  (band_evt_taken[c]),
        .evt_valid       (evt_valid[c]),
        .evt             (evt[c]),
        .walk_start_valid(walk_start_valid[c]),
        .walk_start      (walk_start[c]),
        .reduce_done     (reduce_done[c])
    );

    // row flits of each pass, the last one marked, and the count of passes sent
    int row_pass;
    int row_flit;
    int row_wait;
    always @(posedge clk) begin
      if (!rst_n || start) begin
        row_tx_valid[c] <= 1'b0;
        rows_sent[c] <= '0;
        row_pass = 0;
        row_flit = 0;
        row_wait = 0;
      end else if (clear || !running) begin
        // like the row sink, a flit on its way out is held through an abort
        if (row_tx_ready[c]) row_tx_valid[c] <= 1'b0;
      end else if (c < last) begin
        if (row_tx_valid[c] && row_tx_ready[c]) begin
          row_tx_valid[c] <= 1'b0;
          row_wait = $urandom_range(3);
          if (row_flit == flits[c][row_pass] - 1) begin
            rows_sent[c] <= rows_sent[c] + 1'b1;
            row_pass++;
            row_flit = 0;
            if ($urandom_range(3) == 0) row_wait = $urandom_range(40);
          end else begin
            row_flit++;
          end
        end else if (!row_tx_valid[c] && row_pass <= run_last) begin
          if (row_wait > 0) begin
            row_wait--;
          end else begin
            row_tx_valid[c] <= 1'b1;
            row_tx_flit[c] <= '0;
            row_tx_flit[c].pass <= pass_t'(row_pass);
            row_tx_flit[c].step <= band_width_t'(row_flit);
            row_tx_flit[c].second_valid <= row_flit == flits[c][row_pass] - 1;
            row_tx_flit[c].first.h <= score_t'(c);
          end
        end
      end
    end

    // the drop unit's summaries, each pass once the summary of the rows before it is in
    int sum_pass;
    int sum_wait;
    bit sum_in;
    always @(posedge clk) begin
      if (!rst_n || start || clear) begin
        sum_valid[c] <= 1'b0;
        sum_pass = 0;
        sum_wait = 0;
      end else if (running && c <= last) begin
        if (sum_valid[c] && sum_ready[c]) begin
          sum_valid[c] <= 1'b0;
          sum_pass++;
          sum_wait = $urandom_range(3) == 0 ? $urandom_range(60) : $urandom_range(4);
        end else if (!sum_valid[c] && sum_pass <= run_last) begin
          sum_in = (c == 0) ? (sum_pass == 0 || relayed[sum_pass-1]) : received[c][sum_pass];
          if (sum_in && sum_wait > 0) begin
            sum_wait--;
          end else if (sum_in) begin
            sum_valid[c] <= 1'b1;
            sum[c] <= summary[c][sum_pass];
          end
        end
      end
    end

    // the band controller's decisions on the last core, at most two passes ahead of the events
    int dec_pass;
    int dec_wait;
    always @(posedge clk) begin
      if (!rst_n || start || clear) begin
        band_evt_pending[c] <= 1'b0;
        dec_pass = 0;
        dec_wait = $urandom_range(20);
      end else if (running && c == last && adaptive) begin
        if (band_evt_pending[c] && band_evt_taken[c]) begin
          band_evt_pending[c] <= 1'b0;
          dec_pass++;
          dec_wait = $urandom_range(30);
        end else if (!band_evt_pending[c] && dec_pass + 2 < passes && dec_pass <= run_last &&
                     (dec_pass < 2 || relayed[dec_pass-2])) begin
          if (dec_wait > 0) begin
            dec_wait--;
          end else begin
            band_evt_pending[c] <= 1'b1;
            band_evt_lo[c] <= decision[dec_pass];
          end
        end
      end
    end

    // the previous core's rows and summaries, in order
    int rx_pass;
    int rx_flit;
    int rx_summary;
    always @(posedge clk) begin
      if (!rst_n || start || clear) begin
        ring_ready[c] <= 1'b0;
        rx_pass = 0;
        rx_flit = 0;
        rx_summary = 0;
      end else if (running && c > 0 && c <= last) begin
        ring_ready[c] <= $urandom_range(3) != 0;
        if (ring_valid[c] && ring_ready[c]) begin
          row_flit_t row;
          row = row_flit_t'(cw_rx[c].payload);
          if (int'(row.pass) != rx_pass || int'(row.step) != rx_flit ||
              row.first.h != score_t'(c - 1))
            fail($sformatf(
                 "core %0d: row flit %0d of pass %0d, expected %0d of %0d",
                 c,
                 row.step,
                 row.pass,
                 rx_flit,
                 rx_pass
                 ));
          if (row.second_valid) begin
            rx_pass++;
            rx_flit = 0;
          end else begin
            rx_flit++;
          end
        end
        if (flit_sum_valid[c]) begin
          checks++;
          if (rx_summary > run_last) fail($sformatf("core %0d: summary past the last pass", c));
          else if (flit_sum[c] != summary[c-1][rx_summary])
            fail($sformatf("core %0d: summary of pass %0d differs", c, rx_summary));
          if (rx_pass <= rx_summary)
            fail($sformatf("core %0d: summary of pass %0d ahead of its rows", c, rx_summary));
          received[c][rx_summary] <= 1'b1;
          rx_summary++;
        end
        if (cw_rx[c].valid && cw_rx[c].ready && cw_rx[c].hdr.ftype == FLIT_REDUCE &&
            cw_rx[c].hdr.epoch == ctx[c].epoch && rx_summary != run_last + 1)
          fail($sformatf("core %0d: reduction ahead of summary %0d", c, rx_summary));
      end
    end

    // the end of the job: drain, then the reduction, raised before the last summary has left
    int end_wait;
    always @(posedge clk) begin
      if (!rst_n || start || clear) begin
        drain[c] <= 1'b0;
        reduce_start[c] <= 1'b0;
        core_done[c] <= 1'b0;
        end_wait = $urandom_range(30);
      end else if (running && c <= last && !core_done[c]) begin
        drain[c] <= 1'b0;
        if (reduce_start[c] && reduce_done[c]) begin
          reduce_start[c] <= 1'b0;
          core_done[c] <= 1'b1;
          if (next_summary[c] <= run_last)
            fail($sformatf("core %0d: reduced before its last summary was taken", c));
        end else if (!reduce_start[c] && (c == last || row_pass > run_last) &&
                     sum_pass >= run_last) begin
          if (end_wait > 0) begin
            end_wait--;
            if (end_wait == 1) drain[c] <= 1'b1;
          end else begin
            reduce_start[c] <= 1'b1;
          end
        end
        if (sum_valid[c] && sum_ready[c]) next_summary[c] <= next_summary[c] + 1;
      end
    end

    always @(posedge clk) begin
      if (start) active[c] <= c < group;
      else if (!rst_n || clear || core_done[c]) active[c] <= 1'b0;
    end

    assign tx_busy[c] = cw_tx[c].valid;

    // an offered flit holds until taken, also through an abort
    logic                           tx_held;
    flit_hdr_t                      tx_hdr;
    logic      [FLIT_PAYLOAD_W-1:0] tx_payload;
    always @(posedge clk) begin
      if (!rst_n) begin
        tx_held <= 1'b0;
      end else begin
        if (tx_held && !(cw_tx[c].valid && cw_tx[c].hdr == tx_hdr &&
                         cw_tx[c].payload == tx_payload))
          fail($sformatf(
               "core %0d: offered flit of type %0d changed to %0d, valid %0d",
               c,
               tx_hdr.ftype,
               cw_tx[c].hdr.ftype,
               cw_tx[c].valid
               ));
        tx_held <= cw_tx[c].valid && !cw_tx[c].ready;
        tx_hdr <= cw_tx[c].hdr;
        tx_payload <= cw_tx[c].payload;
        if (cw_tx[c].valid && (c >= last || c >= group))
          fail($sformatf("core %0d: clockwise flit from the last core", c));
        if (cw_tx[c].valid && cw_tx[c].ready && cw_tx[c].hdr.dest != core_id_t'(c + 1))
          fail($sformatf("core %0d: flit to core %0d", c, cw_tx[c].hdr.dest));
      end
    end

    // events
    always @(posedge clk) begin
      if (rst_n && evt_valid[c]) begin
        if (running && evt[c].kind == CORE_EVT_ERROR && evt[c].poisoned && c == poison_core) begin
          checks++;
          if (poisons_seen != 0) fail($sformatf("core %0d: second poison event", c));
          if (evt[c].slot != ctx[c].slot || evt[c].epoch != ctx[c].epoch)
            fail("poison event of another run");
          poisons_seen <= poisons_seen + 1;
        end else if (c != last || !running) begin
          fail($sformatf("core %0d: event of kind %0d", c, evt[c].kind));
        end else if (evt[c].kind == CORE_EVT_BAND) begin
          checks++;
          if (next_event >= events) begin
            fail($sformatf("band event %0d of %0d", next_event + 1, events));
          end else begin
            if (evt[c].summary != summary[c][next_event])
              fail($sformatf("band event %0d: summary differs", next_event));
            if (evt[c].band_lo != ((adaptive && next_event + 2 < passes) ? decision[next_event] :
                                   band_off_t'(ctx[c].band_lo)))
              fail($sformatf("band event %0d: offset %0d", next_event, evt[c].band_lo));
            if (evt[c].slot != ctx[c].slot || evt[c].epoch != ctx[c].epoch)
              fail("band event of another run");
            relayed[next_event] <= 1'b1;
          end
          next_event <= next_event + 1;
        end else if (evt[c].kind == CORE_EVT_RESULT) begin
          checks++;
          if (result_seen) fail("second result");
          if (next_event != events)
            fail($sformatf("result after %0d of %0d band events", next_event, events));
          if (evt[c] != expect_evt)
            fail($sformatf(
                 "result: score %0d end %0d,%0d overflow %0d dropped %0d row %0d, expected %0d %0d,%0d %0d %0d %0d",
                 $signed(
                     evt[c].score
                 ),
                 evt[c].query_end,
                 evt[c].target_end,
                 evt[c].tb_overflow,
                 evt[c].dropped,
                 evt[c].drop_row,
                 $signed(
                     expect_evt.score
                 ),
                 expect_evt.query_end,
                 expect_evt.target_end,
                 expect_evt.tb_overflow,
                 expect_evt.dropped,
                 expect_evt.drop_row
                 ));
          result_seen <= 1'b1;
        end else begin
          fail($sformatf("event of kind %0d", evt[c].kind));
        end
      end
      if (rst_n && walk_start_valid[c]) begin
        checks++;
        if (c != last || !expect_walk) fail($sformatf("core %0d: walk start", c));
        else if (walk_start[c].end_row != expect_evt.query_end - 1'b1 ||
                 walk_start[c].end_col != expect_evt.target_end - 1'b1 ||
                 walk_start[c].score != expect_evt.score ||
                 walk_start[c].dropped != expect_evt.dropped)
          fail("walk start differs");
        walk_seen <= 1'b1;
      end
    end
  end

  // links between neighbours, with stalls and flits of another run
  typedef struct packed {
    flit_hdr_t                 hdr;
    logic [FLIT_PAYLOAD_W-1:0] payload;
  } link_flit_t;

  for (genvar c = 0; c < CORES; c++) begin : gen_link
    link_flit_t queue[$];
    link_flit_t foreign;
    always @(posedge clk) begin
      if (!rst_n) begin
        queue = {};
        cw_tx[c].ready <= 1'b0;
        cw_rx[(c+1)%CORES].valid <= 1'b0;
      end else begin
        if (cw_tx[c].valid && cw_tx[c].ready) queue.push_back({cw_tx[c].hdr, cw_tx[c].payload});
        if (cw_rx[(c+1)%CORES].valid && cw_rx[(c+1)%CORES].ready) void'(queue.pop_front());
        if (running && $urandom_range(60) == 0) begin
          foreign.hdr = '0;
          foreign.hdr.ftype = ($urandom_range(1) == 0) ? FLIT_SUMMARY : FLIT_ROW;
          foreign.hdr.slot = ctx[0].slot;
          foreign.hdr.epoch = ctx[0].epoch + 1'b1;
          foreign.payload = {$urandom, $urandom, $urandom, $urandom};
          queue.push_back(foreign);
        end
        cw_tx[c].ready <= queue.size() < LINK_DEPTH && $urandom_range(4) != 0;
        cw_rx[(c+1)%CORES].valid <= queue.size() != 0 && $urandom_range(3) != 0;
        if (queue.size() != 0) begin
          cw_rx[(c+1)%CORES].hdr <= queue[0].hdr;
          cw_rx[(c+1)%CORES].payload <= queue[0].payload;
        end
      end
    end
  end

  // the summaries of every core and pass, with the drop seen from the dropping core on
  function automatic zdrop_sum_t draw_summary(input int c, input int p, input int drop_row);
    zdrop_sum_t s;
    int rows;
    rows = int'(ctx[0].query_len);
    s = '0;
    s.pass = pass_t'(p);
    s.best_found = $urandom_range(7) != 0;
    s.best_h = $urandom_range(5) == 0 ? '0 : score_t'($urandom_range(2000) - 1000);
    s.best_row = qlen_t'($urandom_range(rows - 1));
    s.best_col = tlen_t'($urandom_range(3000));
    s.end_found = $urandom_range(7) != 0;
    s.end_h = $urandom_range(4) == 0 ? SCORE_NEG_INF : score_t'($urandom_range(2000) - 1000);
    s.end_col = tlen_t'($urandom_range(3000));
    if (drop_pass >= 0 && (p > drop_pass || (p == drop_pass && c >= drop_core))) begin
      s.dropped = 1'b1;
      s.drop_row = qlen_t'(drop_row);
      s.best_found = 1'b1;
      s.best_h = score_t'($urandom_range(1000) + 1);
      s.best_row = qlen_t'($urandom_range(drop_row - 1));
    end
    return s;
  endfunction

  // flits on their way out leave before the next start, as a busy core is not started
  task automatic wait_quiet();
    int cycles;
    cycles = 0;
    while (tx_busy != '0 && cycles < WATCHDOG) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      fail("watchdog: flits still offered after the job");
      finish();
    end
  endtask

  task automatic run_job(input int n);
    int rows_per_pass;
    int rows;
    int drop_row;
    int lowest;
    bit overflow;
    zdrop_sum_t final_sum;
    logic found;
    score_t score;
    qlen_t row;
    tlen_t col;
    logic empty;
    logic unreached;
    int cycles;
    int abort_at;

    group = 1 << $urandom_range(CORES == 4 ? 2 : 1);
    last = group - 1;
    passes = $urandom_range(MAX_PASSES - 1) + 1;
    rows_per_pass = PES * group;
    rows = (passes - 1) * rows_per_pass + $urandom_range(rows_per_pass - 1) + 1;
    mode = $urandom_range(2);
    adaptive = $urandom_range(1);
    score_only = $urandom_range(3) == 0;
    drop_pass = -1;
    drop_core = 0;
    drop_row = 0;
    if ($urandom_range(9) >= 4) begin
      drop_row = $urandom_range(rows - 1);
      if (drop_row == 0) drop_row = 1;
      drop_pass = drop_row / rows_per_pass;
      drop_core = (drop_row % rows_per_pass) / PES;
      drops++;
    end
    run_last = (drop_pass < 0 || drop_pass + 1 > passes - 1) ? passes - 1 : drop_pass + 1;
    events   = 0;
    for (int p = 0; p <= passes - 2; p++) if (drop_pass < 0 || p <= drop_pass) events++;

    for (int c = 0; c < CORES; c++) begin
      ctx[c] = '0;
      ctx[c].mode = mode_e'(mode);
      ctx[c].score_only = score_only;
      ctx[c].query_len = qlen_t'(rows);
      ctx[c].target_len = tlen_t'(3001);
      ctx[c].group_log2 = 3'($clog2(group));
      ctx[c].group_pos = core_id_t'(c);
      ctx[c].slot = slot_t'(n % 16);
      ctx[c].epoch = epoch_t'(n / 16);
      ctx[c].passes = pass_t'(passes);
      ctx[c].band_lo = band_lo_t'($urandom_range(200) - 100);
      ctx[c].band_step = adaptive ? band_shift_t'(3) : '0;
      ctx[c].zdrop = zdrop_t'($urandom_range(65534) + 1);
      best[c] = '0;
      best[c].valid = $urandom_range(1);
      best[c].score = score_t'($urandom_range(500));
      best_index[c] = PES_LOG2'($urandom_range(PES - 1));
      tb_overflow[c] = $urandom_range(3) == 0;
      lost_row[c] = tb_overflow[c] ? qlen_t'($urandom_range(rows - 1)) : LOST_ROW_NONE;
    end
    for (int p = 0; p < MAX_PASSES; p++) begin
      decision[p] = band_off_t'($urandom_range(400) - 200);
      relayed[p]  = 1'b0;
      for (int c = 0; c < CORES; c++) begin
        flits[c][p] = $urandom_range(5) + 1;
        received[c][p] = 1'b0;
        summary[c][p] = draw_summary(c, p, drop_row);
      end
    end

    poison_core = ($urandom_range(9) == 0) ? $urandom_range(group - 1) : -1;

    // the result from the last core's last summary
    final_sum = summary[last][run_last];
    found = final_sum.best_found;
    score = final_sum.best_h;
    row = final_sum.best_row;
    col = final_sum.best_col;
    if (!final_sum.dropped && mode != 0) begin
      found = final_sum.end_found;
      score = final_sum.end_h;
      row   = qlen_t'(rows - 1);
      col   = final_sum.end_col;
    end
    lowest   = LOST_ROW_NONE;
    overflow = 0;
    for (int c = 0; c < group; c++) begin
      if (!score_only && tb_overflow[c]) overflow = 1;
      if (!score_only && lost_row[c] < lowest) lowest = lost_row[c];
    end
    if (final_sum.dropped) overflow = lowest <= row;
    empty = !found || (mode == 0 && score == '0);
    unreached = found && mode != 0 && score == SCORE_NEG_INF;
    expect_evt = '0;
    expect_evt.kind = CORE_EVT_RESULT;
    expect_evt.slot = ctx[0].slot;
    expect_evt.epoch = ctx[0].epoch;
    expect_evt.score = empty ? '0 : score;
    expect_evt.query_end = empty ? '0 : row + 1'b1;
    expect_evt.target_end = empty ? '0 : col + 1'b1;
    expect_evt.tb_overflow = overflow;
    expect_evt.poisoned = poison_core >= 0;
    expect_evt.dropped = final_sum.dropped;
    expect_evt.drop_row = final_sum.dropped ? final_sum.drop_row : '0;
    expect_walk = !score_only && !overflow && !empty && !unreached;

    abort_at = ($urandom_range(7) == 0) ? $urandom_range(400) + 5 : -1;
    poisons_seen = 0;
    next_event = 0;
    result_seen = 0;
    walk_seen = 0;
    for (int c = 0; c < CORES; c++) next_summary[c] = 0;
    @(negedge clk);
    start = 1;
    @(negedge clk);
    start   = 0;
    running = 1;
    cycles  = 0;
    while (!(result_seen && core_done[last]) && cycles < WATCHDOG) begin
      @(negedge clk);
      cycles++;
      if (cycles == abort_at) begin
        clear = 1;
        @(negedge clk);
        clear   = 0;
        running = 0;
        wait_quiet();
        repeat (5) @(negedge clk);
        aborts++;
        jobs_done++;
        return;
      end
    end
    for (int c = 0; c < group; c++) begin
      while (!core_done[c] && cycles < WATCHDOG) begin
        @(negedge clk);
        cycles++;
      end
    end
    if (cycles >= WATCHDOG) begin
      fail($sformatf("watchdog: %0d of %0d band events, result %0d", next_event, events, result_seen
           ));
      finish();
    end
    repeat (3) @(negedge clk);
    if (walk_seen != expect_walk)
      fail($sformatf("walk start %0d, expected %0d", walk_seen, expect_walk));
    if (poisons_seen != (poison_core >= 0)) fail($sformatf("%0d poison events", poisons_seen));
    running = 0;
    wait_quiet();
    repeat (5) @(negedge clk);
    jobs_done++;
  endtask

  initial begin
    int jobs;
    start = 0;
    clear = 0;
    running = 0;
    group = 1;
    last = 0;
    poison_core = -1;
    run_last = 0;
    passes = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 200;
    if (!$value$plusargs("name=%s", name)) name = "pass_result";
    for (int c = 0; c < CORES; c++) begin
      ctx[c] = '0;
      tb_overflow[c] = 1'b0;
      lost_row[c] = LOST_ROW_NONE;
      best[c] = '0;
      best_index[c] = '0;
      sum[c] = '0;
      row_tx_flit[c] = '0;
      band_evt_lo[c] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < jobs; n++) run_job(n);
    finish();
  end

endmodule
