module tb_lane_core
  import msw_pkg::*;
  import msw_wave_pkg::*;
  import msw_ref_pkg::*;
#(
    parameter int PES = 16,
    parameter int NUM_CORES = 4
);

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  logic                               start;
  logic                               abort;
  job_ctx_t                           ctx              [NUM_CORES];
  logic                               busy             [NUM_CORES];
  logic                               evt_valid        [NUM_CORES];
  core_evt_t                          evt              [NUM_CORES];
  logic                               target_ready;
  logic         [                9:0] target_words;
  logic         [               15:0] query_ready;
  logic         [               15:0] query_taken      [NUM_CORES];
  spill_count_t                       spill_commit;
  logic                               walk_valid       [NUM_CORES];
  walk_start_t                        walk_start       [NUM_CORES];
  logic         [PERF_PE_COUNT_W-1:0] perf_cells       [NUM_CORES];
  logic         [PERF_PE_COUNT_W-1:0] perf_active      [NUM_CORES];

  // test knobs
  logic                               score_only;
  logic                               overflow;
  logic                               poison_spill;
  logic                               poison_unwritten;
  int                                 poison_address;
  sbuf_lanes_t                        poison_lanes;
  logic                               checking;
  logic                               error_seen;

  msw_sbuf_rd_if sbuf_rd[NUM_CORES] ();
  msw_sbuf_wr_if sbuf_wr[NUM_CORES] ();
  msw_flit_stream_if cw_tx[NUM_CORES] ();
  msw_flit_stream_if cw_rx[NUM_CORES] ();
  msw_ptr_if #(.PES(PES)) ptr[NUM_CORES] ();
  msw_band_if band[NUM_CORES] ();
  msw_band_rd_if walk_table[NUM_CORES] ();
  logic                       band_valid;
  band_off_t                  band_lo;
  zdrop_sum_t                 band_sum;

  int                         group;
  logic       [NUM_CORES-1:0] start_core;
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) start_core[c] = start && (c < group);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    // no walker reads the band table here
    assign walk_table[c].read = 1'b0;
    assign walk_table[c].pass = '0;

    msw_pass_ctrl #(
        .NUM_CORES(NUM_CORES),
        .PES      (PES)
    ) u_pass (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start_core[c]),
        .job_abort       (abort),
        .ctx             (ctx[c]),
        .core_id         (core_id_t'(c)),
        .busy            (busy[c]),
        .evt_valid       (evt_valid[c]),
        .evt             (evt[c]),
        .target_ready    (target_ready),
        .target_words    (target_words),
        .query_ready     (query_ready),
        .query_taken     (query_taken[c]),
        .sbuf_rd         (sbuf_rd[c]),
        .sbuf_wr         (sbuf_wr[c]),
        .spill_commit    (spill_commit),
        .cw_tx           (cw_tx[c]),
        .cw_rx           (cw_rx[c]),
        .ptr             (ptr[c]),
        .band_valid      (band_valid),
        .band_lo_in      (band_lo),
        .band_sum_in     (band_sum),
        .band            (band[c]),
        .walk_table      (walk_table[c]),
        .tb_overflow     (overflow),
        .tb_lost_row     (LOST_ROW_NONE),
        .ptr_space       (1'b1),
        .tb_done         (1'b1),
        .walk_start_valid(walk_valid[c]),
        .walk_start      (walk_start[c]),
        .perf_cells      (perf_cells[c]),
        .perf_active     (perf_active[c])
    );
  end

  // shared buffer model: in-order reads and writes per client, random latency
  sbuf_data_t  memory                             [int];
  sbuf_lanes_t written                            [int];
  int          read_latency_min = 2;
  int          read_latency_max = 12;
  int          ring_latency_min = 1;
  int          ring_latency_max = HOP_LATENCY_MAX;
  int          busy_permille = 200;

  function automatic sbuf_data_t read_word(input int address);
    if (memory.exists(address)) return memory[address];
    return '0;
  endfunction

  // poisoned lanes of a read, where a lane never written reads as uncorrectable
  function automatic sbuf_lanes_t lane_poison(input int address);
    if (address == poison_address) return poison_lanes;
    if (!poison_unwritten) return '0;
    if (written.exists(address)) return ~written[address];
    return '1;
  endfunction

  function automatic void mark_written(input int address, input sbuf_lanes_t lanes);
    if (written.exists(address)) written[address] |= lanes;
    else written[address] = lanes;
  endfunction

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_port
    int          read_address [$];
    longint      read_time    [$];
    int          write_address[$];
    sbuf_data_t  write_data   [$];
    sbuf_lanes_t write_lanes  [$];
    logic        write_spill  [$];
    longint      write_time   [$];
    longint      now = 0;

    logic        read_poison  [$];
    logic        read_early   [$];

    always @(posedge clk) begin
      now++;
      if (!rst_n) begin
        read_address.delete();
        read_time.delete();
        read_poison.delete();
        read_early.delete();
        write_address.delete();
        write_data.delete();
        write_lanes.delete();
        write_spill.delete();
        write_time.delete();
      end
      if (sbuf_rd[c].req_valid && sbuf_rd[c].req_ready) begin
        read_address.push_back(sbuf_rd[c].req_addr);
        read_poison.push_back(
            poison_spill && sbuf_rd[c].req_addr >= REGION_SPILL &&
                              sbuf_rd[c].req_addr < REGION_QUERY);
        read_time.push_back(now + $urandom_range(read_latency_min, read_latency_max));
        read_early.push_back(
            !target_ready && sbuf_rd[c].req_addr < REGION_SPILL &&
                             sbuf_rd[c].req_addr >= REGION_TARGET + int'(target_words));
      end
      if (sbuf_rd[c].rsp_valid && sbuf_rd[c].rsp_ready) begin
        void'(read_address.pop_front());
        void'(read_time.pop_front());
        void'(read_poison.pop_front());
        void'(read_early.pop_front());
      end
      if (sbuf_wr[c].req_valid && sbuf_wr[c].req_ready) begin
        write_address.push_back(sbuf_wr[c].req_addr);
        write_data.push_back(sbuf_wr[c].req_data);
        write_lanes.push_back(sbuf_wr[c].req_lanes);
        write_spill.push_back(sbuf_wr[c].req_spill);
        write_time.push_back(now + $urandom_range(2, 10));
      end
      sbuf_wr[c].ack <= 1'b0;
      if (write_time.size() > 0 && write_time[0] <= now) begin
        sbuf_data_t word;
        sbuf_wr[c].ack <= 1'b1;
        word = read_word(write_address[0]);
        for (int lane = 0; lane < SBUF_LANES; lane++) begin
          if (write_lanes[0][lane]) word[lane*32+:32] = write_data[0][lane*32+:32];
        end
        if (write_spill[0]) spill_commit <= spill_commit + 16'($countones(write_lanes[0]));
        memory[write_address[0]] = word;
        mark_written(write_address[0], write_lanes[0]);
        void'(write_address.pop_front());
        void'(write_data.pop_front());
        void'(write_lanes.pop_front());
        void'(write_spill.pop_front());
        void'(write_time.pop_front());
      end
    end

    always @(negedge clk) begin
      sbuf_rd[c].req_ready <= rst_n && ($urandom_range(0, 999) >= busy_permille);
      sbuf_wr[c].req_ready <= rst_n && ($urandom_range(0, 999) >= busy_permille);
      if (read_time.size() > 0 && read_time[0] <= now) begin
        sbuf_rd[c].rsp_valid  <= 1'b1;
        // a target word read before it landed returns junk
        sbuf_rd[c].rsp_data   <= read_early[0] ? {8{$urandom}} : read_word(read_address[0]);
        sbuf_rd[c].rsp_poison <= read_poison[0] ? 8'hFF : lane_poison(read_address[0]);
      end else begin
        sbuf_rd[c].rsp_valid <= 1'b0;
      end
    end
  end

  // clockwise ring model, in order per link
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_link
    flit_hdr_t                      link_hdr    [$];
    logic      [FLIT_PAYLOAD_W-1:0] link_payload[$];
    longint                         link_time   [$];
    longint                         now = 0;
    localparam int SOURCE = (c + NUM_CORES - 1) % NUM_CORES;

    assign cw_tx[SOURCE].ready = rst_n && (link_hdr.size() < 6);

    always @(posedge clk) begin
      now++;
      if (!rst_n) begin
        link_hdr.delete();
        link_payload.delete();
        link_time.delete();
      end
      if (cw_tx[SOURCE].valid && cw_tx[SOURCE].ready) begin
        link_hdr.push_back(cw_tx[SOURCE].hdr);
        link_payload.push_back(cw_tx[SOURCE].payload);
        link_time.push_back(now + $urandom_range(ring_latency_min, ring_latency_max));
      end
      if (cw_rx[c].valid && cw_rx[c].ready) begin
        void'(link_hdr.pop_front());
        void'(link_payload.pop_front());
        void'(link_time.pop_front());
      end
    end

    always @(negedge clk) begin
      if (link_time.size() > 0 && link_time[0] <= now) begin
        cw_rx[c].valid   <= 1'b1;
        cw_rx[c].hdr     <= link_hdr[0];
        cw_rx[c].payload <= link_payload[0];
      end else begin
        cw_rx[c].valid <= 1'b0;
      end
    end
  end

  // activity counts
  longint perf_cells_total;
  longint perf_active_total;
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      perf_cells_total += perf_cells[c];
      perf_active_total += perf_active[c];
    end
  end

  // job under test
  ref_job_t    job;
  ref_dp_t     dp;
  ref_result_t expect_result;
  int          group_rows;
  int          margin;
  int          period;
  int          passes;
  int          width;
  int          errors;
  int          total_errors;
  int          jobs;
  longint      cells_seen;
  int          slices_written;
  int          run_passes;
  zdrop_sum_t  expect_sum     [$];
  int          drops_seen;
  int          zdrop_jobs_run;
  logic        result_seen;
  logic        walk_seen;
  epoch_t      epoch;

  task automatic fail(input string why);
    errors++;
    if (errors <= 10) $display("core: %s", why);
  endtask

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_check
    always @(negedge clk) begin
      if (rst_n && ptr[c].valid && c < group)
        check_pointers(c, ptr[c].step, ptr[c].word, ptr[c].mask);
      if (rst_n && checking && evt_valid[c] && c < group) check_event(c, evt[c]);
      if (rst_n && checking && walk_valid[c] && c < group) check_walk(c, walk_start[c]);
    end
  end

  task automatic check_pointers(input int core, input int step, input logic [PES*PTR_W-1:0] word,
                                input logic [PES-1:0] mask);
    int pass;
    int m;
    int i;
    int index;
    for (int k = 0; k < PES; k++) begin
      pass = -1;
      m = 0;
      for (int p = 0; p < run_passes; p++) begin
        if (step - p * period - 2 * k >= 0 && step - p * period - 2 * k < width) begin
          pass = p;
          m = step - p * period - 2 * k;
        end
      end
      i = pass * group_rows + core * PES + k;
      if (pass < 0 || i >= job.query.size()) begin
        if (mask[k])
          fail($sformatf("core %0d step %0d PE %0d: mask outside the rows", core, step, k));
        continue;
      end
      index = i * width + m;
      if (mask[k] !== dp.computed[index]) begin
        fail($sformatf(
             "core %0d step %0d cell (%0d,%0d): mask %0b expected %0b",
             core,
             step,
             i,
             m,
             mask[k],
             dp.computed[index]
             ));
      end else if (mask[k]) begin
        cells_seen++;
        if (word[k*PTR_W+:PTR_W] !== dp.ptr[index][3:0]) begin
          fail($sformatf(
               "core %0d step %0d cell (%0d,%0d): pointer %h expected %h",
               core,
               step,
               i,
               m,
               word[k*PTR_W+:PTR_W],
               dp.ptr[index]
               ));
        end
      end
    end
  endtask

  task automatic check_event(input int core, input core_evt_t event_seen);
    if (event_seen.kind == CORE_EVT_BAND && job.zdrop > 0) begin
      check_summary_event(core, event_seen);
      band_decisions++;
      return;
    end
    if (event_seen.kind == CORE_EVT_BAND) begin
      if (core != group - 1 || band_step == 0) begin
        fail($sformatf("band event from core %0d, step %0d", core, band_step));
      end else if (band_decisions + 2 >= passes ||
                   int'(event_seen.band_lo) != dp.pass_lo[band_decisions+2] ||
                   event_seen.epoch != epoch) begin
        fail($sformatf(
             "band decision %0d at %0d expected %0d",
             band_decisions,
             event_seen.band_lo,
             dp.pass_lo[band_decisions+2]
             ));
      end
      band_decisions++;
      return;
    end
    if (event_seen.kind == CORE_EVT_ERROR && (poison_spill || poison_address >= 0) &&
        event_seen.poisoned) begin
      error_seen = 1;
      return;
    end
    if (event_seen.kind != CORE_EVT_RESULT) begin
      fail($sformatf("core %0d: event kind %0d", core, event_seen.kind));
      return;
    end
    if (event_seen.tb_overflow !== (overflow && !score_only))
      fail($sformatf("overflow flag %b in the result, %p", event_seen.tb_overflow, event_seen));
    if (event_seen.poisoned !== error_seen) fail("poisoned flag in the result");
    if (core != group - 1) fail($sformatf("result from core %0d", core));
    if (event_seen.dropped !== expect_result.dropped ||
        int'(event_seen.drop_row) != (expect_result.dropped ? expect_result.drop_row : 0)) begin
      fail($sformatf(
           "result dropped %b at row %0d, expected %b at row %0d",
           event_seen.dropped,
           event_seen.drop_row,
           expect_result.dropped,
           expect_result.drop_row
           ));
    end
    result_seen = 1;
    if (int'($signed(
            event_seen.score
        )) != expect_result.score || int'(event_seen.query_end) != expect_result.query_end ||
            int'(event_seen.target_end) != expect_result.target_end) begin
      fail($sformatf(
           "result %0d ends (%0d,%0d) expected %0d ends (%0d,%0d)",
           $signed(
               event_seen.score
           ),
           event_seen.query_end,
           event_seen.target_end,
           expect_result.score,
           expect_result.query_end,
           expect_result.target_end
           ));
    end
  endtask

  task automatic check_walk(input int core, input walk_start_t walk);
    walk_seen = 1;
    if (score_only || overflow) fail("walk start in a score-only or overflowed job");
    if (walk.dropped !== expect_result.dropped) fail("dropped flag of the walk start");
    if (expect_result.empty || int'(walk.end_row) != expect_result.end_row ||
        int'(walk.end_col) != expect_result.end_col || walk.epoch != epoch) begin
      fail($sformatf(
           "walk start at (%0d,%0d) expected (%0d,%0d) empty %0b",
           walk.end_row,
           walk.end_col,
           expect_result.end_row,
           expect_result.end_col,
           expect_result.empty
           ));
    end
  endtask

  // Z-drop summaries from the model, one for each pass, as the last core hands them to the relay
  function automatic void zdrop_expect(input ref_job_t job, input ref_dp_t dp, input int width,
                                       input int passes, input int group_rows,
                                       output zdrop_sum_t expect_sum[$]);
    /*verilator no_inline_task*/
    ref_zdrop_t z;
    ref_row_t   row;
    ref_best_t  end_cell;
    ref_job_t   end_job;
    zdrop_sum_t sum;
    int         last_row;
    expect_sum.delete();
    ref_zdrop_start(z);
    last_row = job.query.size() - 1;
    end_job  = job;
    if (end_job.mode == REF_MODE_LOCAL) end_job.mode = REF_MODE_SEMI;
    end_cell.found = 0;
    end_cell.score = 0;
    end_cell.row   = -1;
    end_cell.col   = -1;
    ref_zdrop_dp_row(dp, last_row, row);
    for (int m = 0; m < width; m++) begin
      if (row.computed[m])
        ref_best_offer(end_job, last_row, last_row + ref_dp_lo(job, dp, last_row) + m, row.h[m],
                       end_cell);
    end
    for (int p = 0; p < passes; p++) begin
      for (int i = p * group_rows; i < (p + 1) * group_rows && i <= last_row; i++) begin
        ref_zdrop_dp_row(dp, i, row);
        ref_zdrop_offer(job, i, ref_dp_lo(job, dp, i), row, z);
      end
      sum = '0;
      sum.pass = pass_t'(p);
      sum.best_found = z.best.found;
      if (z.best.found) begin
        sum.best_h   = score_t'(z.best.score);
        sum.best_row = qlen_t'(z.best.row);
        sum.best_col = tlen_t'(z.best.col);
      end
      sum.dropped = z.dropped;
      if (z.dropped) sum.drop_row = qlen_t'(z.drop_row);
      sum.end_found = last_row < (p + 1) * group_rows;
      sum.end_h = SCORE_NEG_INF;
      if (sum.end_found && end_cell.found && end_cell.score != REF_NEG_INF) begin
        sum.end_h   = score_t'(end_cell.score);
        sum.end_col = tlen_t'(end_cell.col);
      end
      expect_sum.push_back(sum);
    end
  endfunction

  function automatic int zdrop_events();
    if (!expect_result.dropped) return passes - 1;
    return ref_min(expect_result.drop_row / group_rows, passes - 2) + 1;
  endfunction

  // the last core's event of pass p: its summary, and the offset of pass p+2 where there is one
  task automatic check_summary_event(input int core, input core_evt_t event_seen);
    int expect_lo;
    int p;
    p = band_decisions;
    if (core != group - 1 || p >= zdrop_events()) begin
      fail($sformatf("summary event %0d from core %0d, %0d expected", p, core, zdrop_events()));
      return;
    end
    expect_lo = (band_step != 0 && p + 2 < passes) ? dp.pass_lo[p+2] : job.band_lo;
    if (int'(event_seen.band_lo) != expect_lo || event_seen.epoch != epoch)
      fail($sformatf("summary event %0d offset %0d expected %0d", p, event_seen.band_lo, expect_lo
           ));
    if (event_seen.summary !== expect_sum[p])
      fail($sformatf(
           "summary of pass %0d\n  seen     %s\n  expected %s",
           p,
           summary_string(
               event_seen.summary
           ),
           summary_string(
               expect_sum[p]
           )
           ));
  endtask

  `include "msw_zdrop_sum_string.svh"

  // the scheduler's relay of band decisions to every core of the group, in order
  int         band_step;
  int         band_decisions;
  int         band_announced [NUM_CORES];
  int         band_relay_lo  [        $];
  zdrop_sum_t band_relay_sum [        $];
  longint     band_relay_time[        $];
  longint     band_now = 0;
  int         relay_min = 1;
  int         relay_max = 24;

  always @(posedge clk) begin
    band_now++;
    if (rst_n && evt_valid[group-1] && evt[group-1].kind == CORE_EVT_BAND) begin
      band_relay_lo.push_back(int'($signed(evt[group-1].band_lo)));
      band_relay_sum.push_back(evt[group-1].summary);
      band_relay_time.push_back(band_now + $urandom_range(relay_min, relay_max));
    end
  end

  always @(negedge clk) begin
    band_valid <= 1'b0;
    if (band_relay_time.size() > 0 && band_relay_time[0] <= band_now) begin
      band_valid <= 1'b1;
      band_lo    <= band_off_t'(band_relay_lo.pop_front());
      band_sum   <= band_relay_sum.pop_front();
      void'(band_relay_time.pop_front());
    end
  end

  // every core announces each pass once, in order, with the model's offset
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_announce
    always @(negedge clk) begin
      if (rst_n && checking && band[c].valid && c < group) begin
        if (int'(band[c].pass) != band_announced[c] ||
            band_announced[c] >= ((band_step == 0) ? passes : run_passes)) begin
          fail($sformatf(
               "core %0d announced pass %0d, expected %0d", c, band[c].pass, band_announced[c]));
        end else if (int'(band[c].lo) != ((band_step == 0) ? job.band_lo :
                                           dp.pass_lo[band_announced[c]])) begin
          fail($sformatf("core %0d announced pass %0d at %0d", c, band[c].pass, band[c].lo));
        end
        band_announced[c]++;
      end
    end
  end

  // target window and query slices, as the DMA would place them
  task automatic write_nibble(input int address, input int nibble, input int code);
    sbuf_data_t word;
    word = read_word(address);
    word[nibble*4+:4] = 4'(code);
    memory[address] = word;
    mark_written(address, sbuf_lanes_t'(1) << (nibble / 8));
  endtask

  task automatic write_slice(input int slice);
    for (int r = 0; r < group_rows; r++) begin
      int i;
      i = slice * group_rows + r;
      if (poison_unwritten && i >= job.query.size()) continue;
      write_nibble(REGION_QUERY + REGION_QUERY_SLICE_WORDS * (slice % 2) + r / 64, r % 64,
                   (i < job.query.size()) ? job.query[i] : 4);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && busy[0] && slices_written < passes) begin
      int taken;
      taken = 1 << 30;
      for (int c = 0; c < group; c++) if (int'(query_taken[c]) < taken) taken = query_taken[c];
      if (taken >= slices_written - 1 && $urandom_range(0, 3) == 0) begin
        write_slice(slices_written);
        slices_written++;
        query_ready <= 16'(slices_written);
      end
    end
  end

  // target window landing one word every target_delay cycles from the job start
  int target_delay = 0;
  int target_total;
  int target_wait;

  always @(negedge clk) begin
    if (rst_n && !target_ready && target_delay > 0) begin
      target_wait++;
      if (target_wait >= target_delay) begin
        target_wait = 0;
        if (int'(target_words) < target_total) target_words <= target_words + 1'b1;
        else target_ready <= 1'b1;
      end
    end
  end

  logic quick_start = 0;

  task automatic run_job(input ref_job_t new_job, input int group_log2, input string name,
                         input int abort_after = -1, input int reset_after = -1,
                         input bit abort_wait = 1);
    int   guard;
    logic idle;
    job = new_job;
    group = 1 << group_log2;
    group_rows = group * PES;
    width = job.band_width;
    job.pass_rows = group_rows;
    band_step = ref_step(job);
    if (!$value$plusargs("margin=%d", margin)) margin = wrap_margin(group_log2);
    period = ref_max(width, 2 * group_rows + margin + band_step);
    passes = (job.query.size() + group_rows - 1) / group_rows;
    ref_fill(job, dp);
    ref_best(job, dp, expect_result);
    run_passes = passes;
    if (job.zdrop > 0) begin
      ref_zdrop_t z;
      ref_zdrop_rows(job, dp, z);
      ref_zdrop_end(job, z, expect_result);
      zdrop_expect(job, dp, width, passes, group_rows, expect_sum);
      run_passes = ref_zdrop_passes(job, expect_result);
      zdrop_jobs_run++;
      if (expect_result.dropped) drops_seen++;
    end
    errors = 0;
    cells_seen = 0;
    result_seen = 0;
    walk_seen = 0;
    error_seen = 0;
    checking = (abort_after < 0) && (reset_after < 0);
    epoch = epoch + 1'b1;
    band_relay_lo.delete();
    band_relay_sum.delete();
    band_relay_time.delete();
    band_decisions = 0;
    for (int c = 0; c < NUM_CORES; c++) band_announced[c] = 0;

    memory.delete();
    written.delete();
    foreach (job.target[j]) write_nibble(REGION_TARGET + j / 64, j % 64, job.target[j]);
    slices_written = 0;
    query_ready = '0;
    spill_commit = '0;
    target_total = (job.target.size() + 63) / 64;
    target_wait = 0;
    target_ready = (target_delay == 0);
    target_words = (target_delay == 0) ? 10'(target_total) : '0;

    for (int c = 0; c < NUM_CORES; c++) begin
      ctx[c] = '0;
      ctx[c].mode = mode_e'(job.mode);
      ctx[c].gap_open = penalty_t'(job.gap_open);
      ctx[c].gap_extend = penalty_t'(job.gap_extend);
      ctx[c].gap_open_extend = penalty_sum_t'(job.gap_open + job.gap_extend);
      for (int k = 0; k < 25; k++) ctx[c].matrix[k] = subst_t'(job.matrix[k]);
      ctx[c].band_lo = band_lo_t'(job.band_lo);
      ctx[c].band_width = band_width_t'(width);
      ctx[c].query_len = qlen_t'(job.query.size());
      ctx[c].target_len = tlen_t'(job.target.size());
      ctx[c].group_log2 = 3'(group_log2);
      ctx[c].group_pos = core_id_t'(c);
      ctx[c].epoch = epoch;
      ctx[c].period = period_t'(period);
      ctx[c].passes = pass_t'(passes);
      ctx[c].score_only = score_only;
      ctx[c].band_step = band_shift_t'(band_step);
      ctx[c].zdrop = zdrop_t'(job.zdrop);
      ctx[c].clip_lo = {1'b1, {(BAND_OFF_W - 1) {1'b0}}};
      ctx[c].clip_hi = {1'b0, {(BAND_OFF_W - 1) {1'b1}}};
      if (band_step != 0 && job.mode != REF_MODE_LOCAL) begin
        int lo_min;
        int lo_max;
        ref_reach(job, band_step, passes, 2, lo_min, lo_max);
        ctx[c].clip_lo = band_off_t'(lo_min);
        ctx[c].clip_hi = band_off_t'(lo_max);
      end
    end
    if (!quick_start) @(negedge clk);
    quick_start = 0;
    perf_cells_total = 0;
    perf_active_total = 0;
    start = 1;
    @(negedge clk);
    start = 0;
    guard = 0;

    // reset in the middle of the job, the next job starting in the first cycle after it
    if (reset_after >= 0) begin
      repeat (reset_after) @(negedge clk);
      rst_n = 0;
      repeat (3) @(negedge clk);
      rst_n = 1;
      quick_start = 1;
      total_errors += errors;
      return;
    end

    if (abort_after >= 0) begin
      repeat (abort_after) @(negedge clk);
      abort = 1;
      @(negedge clk);
      abort = 0;
      if (!abort_wait) begin
        quick_start = 1;
        total_errors += errors;
        return;
      end
      idle = 0;
      while (!idle) begin
        @(negedge clk);
        idle = 1;
        for (int c = 0; c < NUM_CORES; c++) if (busy[c]) idle = 0;
        guard++;
        if (guard > 2000) begin
          fail("cores still busy after the abort");
          break;
        end
      end
      total_errors += errors;
      return;
    end
    while (!(result_seen && !busy[group-1])) begin
      @(negedge clk);
      guard++;
      if (guard > 40 * passes * period + 20000) begin
        fail("no result");

        $display("core 1: state %0d step %0d end %0d loaded %0d level %0d space %0d tag %0b",
                 gen_core[1].u_pass.state, gen_core[1].u_pass.u_step.step, gen_core[1].u_pass.plan.step_end,
                 gen_core[1].u_pass.passes_loaded, gen_core[1].u_pass.element_level,
                 gen_core[1].u_pass.sink_space, gen_core[1].u_pass.tag_valid);
        $display("core 0: state %0d step %0d end %0d loaded %0d level %0d space %0d",
                 gen_core[0].u_pass.state, gen_core[0].u_pass.u_step.step, gen_core[0].u_pass.plan.step_end,
                 gen_core[0].u_pass.passes_loaded, gen_core[0].u_pass.element_level,
                 gen_core[0].u_pass.sink_space);
        break;
      end
    end
    repeat (5) @(negedge clk);
    if (job.zdrop > 0 && band_decisions != zdrop_events())
      fail($sformatf(
           "%0d summary events for %0d passes, %0d expected", band_decisions, passes, zdrop_events()
           ));
    else if (job.zdrop == 0 && band_step != 0 && band_decisions != ref_max(passes - 2, 0))
      fail($sformatf("%0d band decisions for %0d passes", band_decisions, passes));
    for (int c = 0; c < group; c++) begin
      if (band_announced[c] != ((band_step == 0) ? passes : run_passes))
        fail($sformatf("core %0d announced %0d of %0d passes", c, band_announced[c], passes));
    end
    if (!expect_result.empty && !walk_seen && !score_only && !overflow) fail("no walk start");
    if (poison_spill && passes > 1 && !error_seen) fail("no error event on poisoned data");
    if (poison_address >= 0 && !error_seen) fail("no error event on a poisoned lane in use");
    if (perf_cells_total != job_cells()) begin
      fail($sformatf("%0d cells counted, %0d computed", perf_cells_total, job_cells()));
    end
    if (perf_active_total < perf_cells_total) fail("fewer active PE cycles than cells");
    if (!score_only && cells_seen != job_cells()) begin
      fail($sformatf("%0d pointers seen, %0d cells computed", cells_seen, job_cells()));
    end
    for (int c = 0; c < group; c++) if (busy[c]) fail($sformatf("core %0d still busy", c));
    if (errors != 0) begin
      $display("core: job %s failed (%0d errors)", name, errors);
      if (band_step != 0) $display("core: pass offsets %p", dp.pass_lo);
    end
    if ($test$plusargs("verbose"))
      $display(
          "core: job %s mode %0d rows %0d band %0d/%0d, %0d cells, %0t",
          name,
          job.mode,
          job.query.size(),
          job.band_lo,
          width,
          cells_seen,
          $time
      );
    total_errors += errors;
    jobs++;
  endtask

  // cells of the passes that run
  function automatic longint job_cells();
    if (job.zdrop > 0) return ref_zdrop_cells(job, expect_result);
    return ref_computed_cells(job);
  endfunction

  function automatic ref_job_t make_job(input int mode, input int query_len, input int target_len,
                                        input int band_lo, input int band_width);
    ref_job_t new_job;
    new_job.mode = mode;
    new_job.gap_open = $urandom_range(0, 12);
    new_job.gap_extend = $urandom_range(0, 4);
    for (int q = 0; q < 5; q++) begin
      for (int t = 0; t < 5; t++) begin
        new_job.matrix[q*5+t] = (q == 4 || t == 4) ?
            -1 : ((q == t) ? $urandom_range(1, 6) : -$urandom_range(1, 8));
      end
    end
    new_job.band_lo = band_lo;
    new_job.band_width = band_width;
    ref_random_pair(query_len, target_len, 80, 30, new_job.query, new_job.target);
    return new_job;
  endfunction

  task automatic random_jobs(input int count, input int group_log2);
    ref_job_t new_job;
    int query_len;
    int target_len;
    int band_width;
    int band_lo;
    for (int n = 0; n < count; n++) begin
      query_len  = $urandom_range(1, 4 * PES * (1 << group_log2));
      target_len = query_len + $urandom_range(0, 40) - 20;
      if (target_len < 1) target_len = 1;
      band_width = $urandom_range(2, 200);
      band_lo = (target_len - query_len) - int'($urandom_range(0, band_width - 1));
      if ($urandom_range(0, 3) == 0) band_lo = -int'($urandom_range(0, 300));
      new_job = make_job(n % 3, query_len, target_len, band_lo, band_width);
      if (!ref_valid(new_job, NUM_CORES, group_log2)) begin
        n--;
        continue;
      end
      run_job(new_job, group_log2, $sformatf("random %0d", n));
    end
  endtask

  // steps against cycles once the cores run, with a quiet memory and ring
  longint run_cycles[NUM_CORES];
  longint run_steps [NUM_CORES];
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_rate
    logic counting = 0;
    always @(posedge clk) begin
      if (gen_core[c].u_pass.state != 3'd4) counting <= 0;
      else if (gen_core[c].u_pass.advance_next && gen_core[c].u_pass.u_step.pop_next) counting <= 1;
      if (gen_core[c].u_pass.state == 3'd4 && counting) begin
        run_cycles[c]++;
        if (gen_core[c].u_pass.advance_next) run_steps[c]++;
        else if ($test$plusargs("verbose"))
          $display(
              "%0t core %0d stall: element %0b turn %0b sink %0b offset %0b edge %0b step %0d ph2 %0d pass2 %0d",
              $time,
              c,
              gen_core[c].u_pass.u_step.element_ready,
              gen_core[c].u_pass.u_step.turn_ready,
              gen_core[c].u_pass.u_step.sink_ready,
              gen_core[c].u_pass.u_step.offset_ready,
              gen_core[c].u_pass.u_step.edge_ready,
              gen_core[c].u_pass.u_step.step,
              gen_core[c].u_pass.u_step.phase2,
              gen_core[c].u_pass.u_step.pass2
          );
      end
    end
  end

  // hop and spill latency: from the step that produced a last-row cell to the step that uses it
  longint produced        [string];
  longint cycle_count = 0;
  int     hop_max;
  int     spill_max;
  always @(posedge clk) cycle_count++;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_latency
    int tail_pass = 0;
    int tail_step = 0;
    always @(negedge clk) begin
      if (rst_n && gen_core[c].u_pass.u_sink.tail_push) begin
        produced[$sformatf(
            "%0d/%0d/%0d",
            c,
            gen_core[c].u_pass.u_sink.tail_entry.pass,
            gen_core[c].u_pass.u_sink.tail_entry.step
        )] = cycle_count - 1;
      end
      if (rst_n && gen_core[c].u_pass.u_source.push_fire && gen_core[c].u_pass.element_level == 0) begin
        int pass;
        int element;
        string key;
        if (gen_core[c].u_pass.u_source.source == 2'd3) begin
          pass = gen_core[c].u_pass.u_source.ring_current.pass;
          element = gen_core[c].u_pass.u_source.ring_step;
          key = $sformatf("%0d/%0d/%0d", c - 1, pass, element);
        end else begin
          pass = gen_core[c].u_pass.u_source.spill_consume / width;
          element = gen_core[c].u_pass.u_source.spill_consume % width;
          key = $sformatf("%0d/%0d/%0d", group - 1, pass, element);
        end
        if (produced.exists(key)) begin
          if (gen_core[c].u_pass.u_source.source == 2'd3) begin
            if (cycle_count + 2 - produced[key] > hop_max)
              hop_max = cycle_count + 2 - produced[key];
          end else if (cycle_count + 2 - produced[key] > spill_max) begin
            spill_max = cycle_count + 2 - produced[key];
          end
        end
      end
    end
  end

  task automatic rate_jobs(input int band_shift = 0);
    ref_job_t new_job;
    int rows;
    // the ring stop delivers a flit 5 cycles after its injection
    busy_permille = 0;
    read_latency_max = 8;
    ring_latency_min = 5;
    ring_latency_max = 5;
    for (int group_log2 = 0; (1 << group_log2) <= NUM_CORES; group_log2++) begin
      rows = PES << group_log2;
      for (int n = 0; n < 2; n++) begin
        new_job = make_job(n, 4 * rows, 4 * rows, -16, 32 + 96 * n);
        if (band_shift != 0) begin
          new_job.band_lo = -new_job.band_width / 2;
          ref_drifting_pair(4 * rows, 4 * rows + rows / 2, 50, 100, new_job.query, new_job.target);
          ref_set_band(new_job, band_shift, group_log2, PES);
        end
        for (int c = 0; c < NUM_CORES; c++) begin
          run_cycles[c] = 0;
          run_steps[c]  = 0;
        end
        hop_max   = 0;
        spill_max = 0;
        produced.delete();
        run_job(new_job, group_log2, $sformatf(
                "rate %0d cores band %0d", 1 << group_log2, new_job.band_width));
        $display(
            "core: %0d-core group, band %0d: hop latency at most %0d, spill latency at most %0d",
            1 << group_log2, new_job.band_width, hop_max, spill_max);
        for (int c = 0; c < (1 << group_log2); c++) begin
          $display("core: %0d-core group, band %0d, period %0d: core %0d %0d steps in %0d cycles",
                   1 << group_log2, new_job.band_width, period, c, run_steps[c], run_cycles[c]);
          if (run_cycles[c] > run_steps[c] + run_steps[c] / 50 + 8) begin
            fail($sformatf("core %0d stalled %0d cycles", c, run_cycles[c] - run_steps[c]));
            total_errors++;
          end
        end
      end
    end
    busy_permille = 200;
    read_latency_max = 12;
    ring_latency_min = 1;
    ring_latency_max = HOP_LATENCY_MAX;
  endtask

  task automatic abort_jobs(input int count, input int group_log2);
    ref_job_t new_job;
    int query_len;
    for (int n = 0; n < count; n++) begin
      query_len = $urandom_range(PES, 4 * PES * (1 << group_log2));
      new_job   = make_job(n % 3, query_len, query_len, -10, 40);
      run_job(new_job, group_log2, $sformatf("aborted %0d", n), $urandom_range(0, 600));
      new_job = make_job((n + 1) % 3, query_len, query_len + 5, -8, 50);
      run_job(new_job, group_log2, $sformatf("after abort %0d", n));
    end
  endtask

  // three aborts, each restarting the core at once while the aborted job's reads are open
  task automatic restart_jobs(input int group_log2);
    ref_job_t new_job;
    int query_len;
    read_latency_min = 30;
    read_latency_max = 40;
    for (int n = 0; n < 3; n++) begin
      query_len = $urandom_range(PES, 3 * PES * (1 << group_log2));
      new_job   = make_job(n % 3, query_len, query_len + 3, -6, 24);
      run_job(new_job, group_log2, $sformatf("restarted %0d", n), 4 + n, -1, 1'b0);
    end
    new_job = make_job(1, 2 * PES, 2 * PES + 7, -9, 30);
    run_job(new_job, group_log2, "after restarts");
    read_latency_min = 2;
    read_latency_max = 12;
  endtask

  task automatic reset_jobs(input int count, input int group_log2);
    ref_job_t new_job;
    int query_len;
    for (int n = 0; n < count; n++) begin
      query_len = $urandom_range(PES, 4 * PES * (1 << group_log2));
      new_job   = make_job(n % 3, query_len, query_len, -10, 40);
      run_job(new_job, group_log2, $sformatf("reset %0d", n), -1, $urandom_range(0, 800));
      new_job = make_job((n + 1) % 3, query_len, query_len + 5, -8, 50);
      run_job(new_job, group_log2, $sformatf("after reset %0d", n));
    end
  endtask

  task automatic directed_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    rows = PES << group_log2;

    for (int mode = 0; mode < 3; mode++) begin
      new_job = make_job(mode, 8, 6, -4, 10);
      new_job.query = {0, 1, 2, 3, 0, 1, 2, 3};
      new_job.target = {2, 3, 0, 1, 2, 3};
      run_job(new_job, group_log2, $sformatf("leading insertion mode %0d", mode));
      new_job = make_job(mode, 2, 5, -1, 6);
      new_job.query = {2, 3};
      new_job.target = {0, 1, 2, 3, 0};
      run_job(new_job, group_log2, $sformatf("leading deletion mode %0d", mode));
    end
    new_job = make_job(0, 2, 2, -2, 4);
    run_job(new_job, group_log2, "two by two local");
    new_job = make_job(1, 3, 4, 0, 2);
    run_job(new_job, group_log2, "three by four global, band 2");
    new_job = make_job(2, 1, 1, 0, 1);
    run_job(new_job, group_log2, "one by one semi-global, band 1");
    new_job = make_job(0, 3 * rows, 3 * rows, 5, 3);
    new_job.target = new_job.query;
    run_job(new_job, group_log2, "optimum on the band edge");
    new_job = make_job(0, 3 * rows, 30, -3 * rows - 20, 3 * rows);
    run_job(new_job, group_log2, "band left of the window at the top");
    new_job = make_job(2, 2 * rows + 3, 300, -20, 2048);
    run_job(new_job, group_log2, "band width 2048");
    new_job = make_job(1, 2 * rows + 1, 2 * rows + 1, -4, 9);
    run_job(new_job, group_log2, "partial last pass");
    new_job = make_job(1, 3 * rows, 3 * rows, -8, 17);
    new_job.gap_open = 255;
    new_job.gap_extend = 255;
    for (int k = 0; k < 25; k++) new_job.matrix[k] = -32;
    new_job.target = new_job.query;
    run_job(new_job, group_log2, "global at the floor across a pass wrap");
    new_job = make_job(1, 2 * rows + 8, 2 * rows + 2068, 2068 - 2047, 2048);
    new_job.gap_open = 255;
    new_job.gap_extend = 255;
    for (int k = 0; k < 25; k++) new_job.matrix[k] = -32;
    run_job(new_job, group_log2, "global at the floor, long window");
    new_job = make_job(0, 2 * rows, 2 * rows, -10, 30);
    foreach (new_job.query[k]) new_job.query[k] = 4;
    run_job(new_job, group_log2, "all-N query local");
    new_job = make_job(1, 2 * rows, 2 * rows + 4, 0, 12);
    foreach (new_job.query[k]) new_job.query[k] = 4 + (k % 12);
    foreach (new_job.target[k]) new_job.target[k] = 4 + (k % 12);
    run_job(new_job, group_log2, "N codes everywhere");
  endtask

  // A band far left of the target keeps the last core filling its spill row before the first
  // step for longer than the load of two passes takes, so the pass controller is still loading
  // when the loader has finished.
  task automatic load_once_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    int query_len[4];
    rows = PES << group_log2;
    query_len = '{rows + 4, rows, 2 * rows + 4, 3 * rows + 1};
    for (int mode = 0; mode < 3; mode++) begin
      foreach (query_len[n]) begin
        new_job = make_job(mode, query_len[n], 100, -700, 1024);
        new_job.gap_open = 11;
        new_job.gap_extend = 1;
        for (int q = 0; q < 5; q++)
        for (int t = 0; t < 5; t++)
        new_job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : ((q == t) ? 2 : -4);
        if (!ref_valid(new_job, NUM_CORES, group_log2)) begin
          fail($sformatf("%0d rows mode %0d: job rejected by the model", query_len[n], mode));
          total_errors++;
          continue;
        end
        run_job(new_job, group_log2, $sformatf("long load, %0d rows, mode %0d", query_len[n], mode));
      end
    end
  endtask

  // boundary row of pass 0 starting next to a target word edge
  task automatic boundary_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    rows = PES << group_log2;
    for (int band_lo = 63; band_lo <= 66; band_lo++) begin
      for (int mode = 0; mode < 3; mode++) begin
        new_job = make_job(mode, 2 * rows + 5, 2 * rows + band_lo + 15, band_lo, 24);
        foreach (new_job.target[j]) new_job.target[j] = (j / 64 + j) % 4;
        foreach (new_job.query[i]) new_job.query[i] = new_job.target[i+band_lo+3];
        if (!ref_valid(new_job, NUM_CORES, group_log2)) begin
          fail($sformatf("band lo %0d mode %0d: job rejected by the model", band_lo, mode));
          total_errors++;
          continue;
        end
        run_job(new_job, group_log2, $sformatf("band lo %0d mode %0d", band_lo, mode));
      end
    end

    // boundary row starting in column 0
    for (int mode = 0; mode < 3; mode++) begin
      new_job = make_job(mode, rows + 3, rows + 40, 1, 12);
      run_job(new_job, group_log2, $sformatf("band lo 1 mode %0d", mode));
    end
  endtask

  // reads that reach past Nq and Nt into lanes that were never written
  task automatic unwritten_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    rows = PES << group_log2;
    for (int mode = 0; mode < 3; mode++) begin
      new_job = make_job(mode, 2, 2, -2, 4);
      run_job(new_job, group_log2, $sformatf("two bases mode %0d", mode));
      new_job = make_job(mode, rows + 3, rows + 8, -4, 16);
      run_job(new_job, group_log2, $sformatf("one row past a pass mode %0d", mode));
      new_job = make_job(mode, 2 * rows + 5, 2 * rows + 45, 30, 24);
      run_job(new_job, group_log2, $sformatf("band right of the diagonal mode %0d", mode));
      new_job = make_job(mode, rows - 3, 70, 70 - rows - 5, 12);
      run_job(new_job, group_log2, $sformatf("band at the window end mode %0d", mode));
    end
    random_jobs(6, group_log2);
  endtask

  // one written lane in use reads as uncorrectable
  task automatic used_poison_job(input int mode, input int address, input int lane,
                                 input string name);
    ref_job_t new_job;
    new_job = make_job(mode, 100, 105, -4, 16);
    poison_address = address;
    poison_lanes = sbuf_lanes_t'(1) << lane;
    run_job(new_job, 0, name);
    poison_address = -1;
  endtask

  // adaptive jobs on drifting pairs: the path leaves the starting diagonal by more than W/2
  task automatic band_jobs(input int count, input int group_log2);
    ref_job_t new_job;
    int rows;
    int query_len;
    int target_len;
    int band_width;
    int shift;
    int drift;
    int tries;
    rows  = PES << group_log2;
    tries = 0;
    for (int n = 0; n < count && tries < 50 * count; n++) begin
      tries++;
      query_len = $urandom_range(3 * rows, 6 * rows);
      band_width = $urandom_range(8, 80);
      shift = (n % 4 == 0) ? 64 : $urandom_range(1, 16);
      drift = (n % 2 == 0) ? $urandom_range(40, 150) : -int'($urandom_range(40, 150));
      target_len = query_len + ((drift > 0) ? query_len * drift / 800 : 0) + $urandom_range(0, 40);
      new_job = make_job(n % 3, query_len, target_len, -band_width / 2, band_width);
      ref_drifting_pair(query_len, target_len, 60, drift, new_job.query, new_job.target);
      ref_set_band(new_job, shift, group_log2, PES);
      if (!ref_valid(new_job, NUM_CORES, group_log2)) begin
        n--;
        continue;
      end
      run_job(new_job, group_log2, $sformatf("drifting %0d, drift %0d, shift %0d", n, drift, shift
              ));
    end
    if (tries >= 50 * count) begin
      fail("too few valid drifting jobs");
      total_errors++;
    end
  endtask

  // one core with the widest band, moving left by the largest shift every pass from pass 2
  task automatic band_wide_left_jobs();
    ref_job_t new_job;
    for (int mode = 0; mode < 2; mode++) begin
      new_job = make_job(mode, 6 * PES, 6 * PES + 60, -10, 2048);
      foreach (new_job.query[i]) new_job.target[i] = new_job.query[i];
      ref_set_band(new_job, 64, 0, PES);
      if (!ref_valid(new_job, NUM_CORES, 0)) begin
        fail($sformatf("wide band mode %0d rejected by the model", mode));
        total_errors++;
        continue;
      end
      run_job(new_job, 0, $sformatf("W 2048 shifting left by 64, mode %0d", mode));
    end
  endtask

  // bands moving left across column 0, where PE 0 takes the column -1 boundary as its diagonal
  task automatic band_column_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    rows = PES << group_log2;
    for (int mode = 0; mode < 3; mode++) begin
      for (int n = 0; n < 3; n++) begin
        new_job = make_job(mode, 8 * rows, 8 * rows - 40, -31, 64);
        ref_drifting_pair(8 * rows, 8 * rows - 40, 40, -200, new_job.query, new_job.target);
        if (mode == 0) new_job.band_lo = -31;
        else new_job.band_lo = -40 - n;
        ref_set_band(new_job, 8, group_log2, PES);
        if (!ref_valid(new_job, NUM_CORES, group_log2)) continue;
        run_job(new_job, group_log2, $sformatf("left across column 0, mode %0d, %0d", mode, n));
      end
    end
  endtask

  // held decisions: a row with no computed cell, a local row at zero
  task automatic band_hold_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    rows = PES << group_log2;
    new_job = make_job(0, 4 * rows, 40, -3 * rows - 20, 3 * rows);
    ref_set_band(new_job, 16, group_log2, PES);
    run_job(new_job, group_log2, "band left of the window");
    new_job = make_job(0, 4 * rows, 4 * rows, -10, 30);
    foreach (new_job.query[k]) new_job.query[k] = 4;
    ref_set_band(new_job, 8, group_log2, PES);
    run_job(new_job, group_log2, "all-N query local");
    new_job = make_job(2, 4 * rows + 3, 4 * rows + 50, -20, 40);
    ref_set_band(new_job, 5, group_log2, PES);
    if (ref_valid(new_job, NUM_CORES, group_log2)) run_job(new_job, group_log2, "random pair");
  endtask

  // Z-drop: pairs that align for a while and then diverge, with a threshold that drops some of
  // them and one so high that none drops
  task automatic zdrop_jobs(input int count, input int group_log2, input int shift = 0,
                            input bit abort_some = 0);
    ref_job_t new_job;
    int rows;
    int query_len;
    int target_len;
    int band_width;
    int keep;
    int tries;
    rows  = PES << group_log2;
    tries = 0;
    for (int n = 0; n < count && tries < 50 * count; n++) begin
      tries++;
      query_len  = $urandom_range(1, 6 * rows);
      target_len = query_len + $urandom_range(0, 40) - 10;
      if (target_len < 1) target_len = 1;
      band_width = $urandom_range(4, 120);
      new_job = make_job(n % 3, query_len, target_len, -band_width / 2, band_width);
      keep = $urandom_range(0, query_len);
      for (int i = keep; i < query_len; i++) begin
        if ($urandom_range(0, 2) != 0) new_job.query[i] = byte'($urandom_range(0, 3));
      end
      if ($urandom_range(0, 5) == 0) new_job.band_lo = -int'($urandom_range(0, 2 * band_width));
      if (shift > 0) ref_set_band(new_job, $urandom_range(1, shift), group_log2, PES);
      case ($urandom_range(
          0, 5
      ))
        0: new_job.zdrop = $urandom_range(5000, 65535);
        1: new_job.zdrop = 1;
        default: new_job.zdrop = $urandom_range(2, 60);
      endcase
      if (!ref_valid(new_job, NUM_CORES, group_log2)) begin
        n--;
        continue;
      end
      if (abort_some && n % 3 == 2)
        run_job(new_job, group_log2, $sformatf("aborted z-drop %0d", n), $urandom_range(0, 1500));
      else run_job(new_job, group_log2, $sformatf("z-drop %0d, Z %0d", n, new_job.zdrop));
    end
  endtask

  // Z-drop jobs on a quiet memory and ring with the relay 3 cycles behind the event: the
  // summaries keep up with the step sequence, and PERF_ACTIVE of the passes that run follows the
  // schedule apart from the cycles the cores stalled
  task automatic zdrop_rate_jobs();
    ref_job_t new_job;
    ref_job_t run_rows;
    int       no_offsets[$];
    int       rows;
    longint   expected;
    longint   stalls;
    busy_permille = 0;
    read_latency_max = 8;
    ring_latency_min = 5;
    ring_latency_max = 5;
    relay_min = 3;
    relay_max = 3;
    for (int group_log2 = 0; group_log2 < 3; group_log2++) begin
      rows = PES << group_log2;
      for (int n = 0; n < 4; n++) begin
        new_job = make_job(n % 3, 6 * rows, 6 * rows, -16, 32 + 64 * (n % 2));
        new_job.gap_open = 4;
        new_job.gap_extend = 1;
        for (int q = 0; q < 5; q++)
        for (int t = 0; t < 5; t++)
        new_job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : ((q == t) ? 2 : -4);
        new_job.query = new_job.target;
        for (int i = 0; i < new_job.query.size(); i++) begin
          if ((n < 2 && i >= 2 * rows + 5 * n) || $urandom_range(0, 19) == 0)
            new_job.query[i] = byte'((new_job.target[i] + 1) % 4);
        end
        new_job.zdrop = (n < 2) ? 20 : 60000;
        for (int c = 0; c < NUM_CORES; c++) begin
          run_cycles[c] = 0;
          run_steps[c]  = 0;
        end
        run_job(new_job, group_log2, $sformatf("z-drop rate %0d cores, %0d", 1 << group_log2, n));
        stalls = 0;
        for (int c = 0; c < (1 << group_log2); c++) stalls += run_cycles[c] - run_steps[c];
        run_rows = job;
        while (run_rows.query.size() > run_passes * group_rows) void'(run_rows.query.pop_back());
        expected = ref_active_steps(run_rows, period, no_offsets);
        $display(
            "core: %0d-core Z-drop job, %0d of %0d passes: PERF_ACTIVE %0d, schedule %0d, %0d stalled cycles",
            1 << group_log2, run_passes, passes, perf_active_total, expected, stalls);
        if (perf_active_total < expected || perf_active_total > expected + stalls * rows) begin
          fail($sformatf(
               "PERF_ACTIVE %0d, the schedule gives %0d with %0d stalled cycles",
               perf_active_total,
               expected,
               stalls
               ));
          total_errors++;
        end
        if (stalls > 8 * (1 << group_log2)) begin
          fail($sformatf("the cores stalled %0d cycles", stalls));
          total_errors++;
        end
      end
    end
    busy_permille = 200;
    read_latency_max = 12;
    ring_latency_min = 1;
    ring_latency_max = HOP_LATENCY_MAX;
    relay_min = 1;
    relay_max = 24;
  endtask

  // Z-drop rows that start at the column -1 boundary under a busy memory, whose cells all lie
  // below the boundary value, so that a stall after the boundary step meets a row best restarted
  task automatic zdrop_edge_jobs(input int count, input int group_log2);
    ref_job_t new_job;
    int rows;
    int width;
    busy_permille = 700;
    read_latency_max = 30;
    rows = PES << group_log2;
    for (int n = 0; n < count; n++) begin
      width = $urandom_range(4, 40);
      new_job = make_job(n % 3, $urandom_range(rows, 3 * rows), 0, 0, width);
      new_job.band_lo = -int'($urandom_range(1, width - 1));
      new_job.gap_open = $urandom_range(1, 4);
      new_job.gap_extend = 1;
      for (int q = 0; q < 5; q++)
      for (int t = 0; t < 5; t++)
      new_job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : ((q == t) ? 2 : -8);
      new_job.target.delete();
      foreach (new_job.query[i]) new_job.target.push_back(byte'((new_job.query[i] + 2) % 4));
      new_job.zdrop = (n % 2 == 0) ? 60000 : $urandom_range(20, 200);
      run_job(new_job, group_log2, $sformatf("z-drop boundary rows %0d, lo %0d", n, new_job.band_lo
              ));
    end
    busy_permille = 200;
    read_latency_max = 12;
  endtask

  // directed Z-drop jobs: the examples of the specification and drops at pass edges
  task automatic zdrop_directed_jobs(input int group_log2);
    ref_job_t new_job;
    int rows;
    rows = PES << group_log2;
    for (int mode = 0; mode < 3; mode++) begin
      new_job = make_job(mode, 10, 10, -1, 3);
      new_job.gap_open = 4;
      new_job.gap_extend = 1;
      for (int q = 0; q < 5; q++)
      for (int t = 0; t < 5; t++)
      new_job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : ((q == t) ? 2 : -4);
      new_job.query  = {0, 1, 2, 3, 0, 1, 2, 2, 2, 2};
      new_job.target = {0, 1, 2, 3, 0, 1, 3, 3, 3, 3};
      new_job.zdrop  = 6;
      run_job(new_job, group_log2, $sformatf("example drop at row 7, mode %0d", mode));
    end
    new_job = make_job(1, 4, 5, -1, 4);
    new_job.gap_open = 4;
    new_job.gap_extend = 1;
    for (int q = 0; q < 5; q++)
      for (int t = 0; t < 5; t++)
        new_job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : ((q == t) ? 2 : -4);
    new_job.query  = {0, 1, 2, 3};
    new_job.target = {0, 1, 2, 3, 0};
    new_job.zdrop  = 3;
    run_job(new_job, group_log2, "example global end cell");

    // a drop in the last row of a pass, in the first row of a pass, and in the next to last pass
    for (int place = 0; place < 3; place++) begin
      int drop_at;
      drop_at = (place == 0) ? rows - 1 : (place == 1) ? 2 * rows : 3 * rows + rows / 2;
      new_job = make_job(place, 5 * rows, 5 * rows, -8, 17);
      new_job.gap_open = 2;
      new_job.gap_extend = 1;
      for (int q = 0; q < 5; q++)
      for (int t = 0; t < 5; t++)
      new_job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : ((q == t) ? 3 : -6);
      new_job.query = new_job.target;
      for (int i = drop_at; i < new_job.query.size(); i++)
      new_job.query[i] = byte'((new_job.target[i] + 1 + i % 3) % 4);
      new_job.zdrop = 10;
      run_job(new_job, group_log2, $sformatf("divergence at row %0d", drop_at));
    end
  endtask

  string test;
  initial begin
    score_only = 0;
    overflow = 0;
    poison_spill = 0;
    poison_unwritten = 0;
    poison_address = -1;
    poison_lanes = '0;
    checking = 1;
    error_seen = 0;
    start = 0;
    abort = 0;
    epoch = '0;
    target_ready = 0;
    target_words = '0;
    query_ready = '0;
    spill_commit = '0;
    total_errors = 0;
    jobs = 0;
    group = 1;
    if (!$value$plusargs("test=%s", test)) test = "core1";
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    case (test)
      "core1": random_jobs(12, 0);
      "core2": random_jobs(8, 1);
      "core4": random_jobs(6, 2);
      "core16": random_jobs(3, 4);
      "core_zdrop16": begin
        zdrop_jobs(4, 3);
        zdrop_jobs(3, 4);
        zdrop_jobs(3, 4, 8);
      end
      "core_directed": begin
        directed_jobs(0);
        directed_jobs(1);
      end
      "core_load_once": begin
        load_once_jobs(0);
        load_once_jobs(1);
      end
      "core_boundary": begin
        boundary_jobs(0);
        boundary_jobs(1);
      end
      "core_abort": abort_jobs(6, 1);
      "core_late_target": begin
        target_delay = 3;
        random_jobs(8, 0);
        random_jobs(4, 1);
        target_delay = 12;
        random_jobs(6, 0);
        abort_jobs(2, 0);
        target_delay = 40;
        random_jobs(6, 0);
        random_jobs(3, 1);
      end
      "core_restart": begin
        restart_jobs(0);
        restart_jobs(1);
      end
      "core_rate": begin
        rate_jobs();
        if (NUM_CORES > 4) test = "core_rate16";
      end
      "core_reset": begin
        reset_jobs(3, 0);
        reset_jobs(3, 1);
      end
      "core_score_only": begin
        score_only = 1;
        random_jobs(6, 0);
        random_jobs(4, 1);
      end
      "core_overflow": begin
        overflow = 1;
        random_jobs(4, 0);
      end
      "core_unwritten": begin
        poison_unwritten = 1;
        unwritten_jobs(0);
        unwritten_jobs(1);
        for (int mode = 0; mode < 3; mode++) begin
          used_poison_job(mode, REGION_QUERY, 0, "first query lane");
          used_poison_job(mode, REGION_QUERY + REGION_QUERY_SLICE_WORDS, 1, "second slice lane");
          used_poison_job(mode, REGION_TARGET, 0, "first target lane");
          used_poison_job(mode, REGION_TARGET + 1, 0, "edge target lane");
        end
      end
      "core_band": begin
        band_jobs(8, 0);
        band_jobs(6, 1);
      end
      "core_band4": band_jobs(6, 2);
      "core_band_wide": band_wide_left_jobs();
      "core_band_column": begin
        band_column_jobs(0);
        band_column_jobs(1);
      end
      "core_band_rate": begin
        relay_min = 8;
        relay_max = 8;
        rate_jobs(32);
      end
      "core_band_late": begin
        // the relay holds each decision long enough that the next pass waits for its offset
        relay_min = 150;
        relay_max = 400;
        band_jobs(4, 0);
        band_jobs(4, 1);
        band_jobs(3, 2);
      end
      "core_band_long": begin
        ref_job_t new_job;
        new_job = make_job(0, 300 * PES, 300 * PES + 100, -8, 16);
        ref_drifting_pair(300 * PES, 300 * PES + 100, 50, 20, new_job.query, new_job.target);
        ref_set_band(new_job, 8, 0, PES);
        run_job(new_job, 0, "300 passes on one core");
      end
      "core_zdrop": begin
        zdrop_directed_jobs(0);
        zdrop_directed_jobs(1);
        zdrop_jobs(12, 0);
        zdrop_jobs(8, 1);
      end
      "core_zdrop4": zdrop_jobs(6, 2);
      "core_zdrop_edge": begin
        zdrop_edge_jobs(12, 0);
        zdrop_edge_jobs(8, 1);
        zdrop_jobs(8, 0);
      end
      "core_zdrop_rate": zdrop_rate_jobs();
      "core_zdrop_band": begin
        zdrop_jobs(8, 0, 16);
        zdrop_jobs(6, 1, 8);
        zdrop_jobs(4, 2, 8);
      end
      "core_zdrop_late": begin
        // relays held long enough that the cores wait for them before pass p+2
        relay_min = 150;
        relay_max = 400;
        zdrop_jobs(6, 0);
        zdrop_jobs(4, 1);
        zdrop_jobs(4, 1, 8);
        zdrop_jobs(6, 1, 0, 1);
      end
      "core_zdrop_score_only": begin
        score_only = 1;
        zdrop_jobs(6, 0);
        zdrop_jobs(4, 1);
      end
      "core_band_hold": begin
        band_hold_jobs(0);
        band_hold_jobs(1);
      end
      "core_poison": begin
        poison_spill = 1;
        random_jobs(4, 0);
      end
      default: begin
        $display("TEST lane_%s FAIL unknown test", test);
        $fatal(1);
      end
    endcase
    if (zdrop_jobs_run != 0) begin
      $display("core: %0d of %0d Z-drop jobs dropped", drops_seen, zdrop_jobs_run);
      if (drops_seen == 0 || drops_seen == zdrop_jobs_run) begin
        $display("core: the Z-drop jobs reached one outcome only");
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST lane_%s%s PASS", test, (PES == 16) ? "" : $sformatf("_%0d", PES));
    end else begin
      $display("TEST lane_%s%s FAIL %0d mismatches in %0d jobs", test, (PES == 16) ? "" : $sformatf
               ("_%0d", PES), total_errors, jobs);
      $error("core test failed");
    end
    $finish;
  end

endmodule
