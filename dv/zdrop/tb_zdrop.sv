module tb_zdrop
  import msw_pkg::*;
  import msw_ref_pkg::*;
#(
    parameter int PES = 16
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int WATCHDOG = 20000;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  // job fields as the pass controller holds them
  logic                       start;
  logic                       clear;
  mode_e                      mode;
  penalty_t                   gap_extend;
  zdrop_t                     zdrop;
  qlen_t                      query_len;
  tlen_t                      target_len;
  band_width_t                band_width;
  pass_t                      passes;
  period_t                    period;
  logic        [         2:0] group_log2;
  core_id_t                   group_pos;

  row_best_t   [     PES-1:0] pe_best;
  logic                       step_valid;
  logic signed [    STEP_W:0] step;
  row_best_t                  row_best;
  logic        [PES_LOG2-1:0] row_pe;
  logic                       row_step_valid;
  logic signed [    STEP_W:0] row_step;
  pass_t                      offset_pass;
  band_off_t                  offset_lo;
  logic                       sum_in_valid;
  zdrop_sum_t                 sum_in;
  logic                       sum_out_valid;
  logic                       sum_out_ready;
  zdrop_sum_t                 sum_out;
  logic                       busy;

  msw_zdrop_sel #(
      .PES(PES)
  ) u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .pe_best       (pe_best),
      .step_valid    (step_valid),
      .step          (step),
      .row_best      (row_best),
      .row_pe        (row_pe),
      .row_step_valid(row_step_valid),
      .row_step      (row_step)
  );

  msw_zdrop_unit #(
      .PES(PES)
  ) u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .clear        (clear),
      .mode         (mode),
      .gap_extend   (gap_extend),
      .zdrop        (zdrop),
      .query_len    (query_len),
      .target_len   (target_len),
      .band_width   (band_width),
      .passes       (passes),
      .period       (period),
      .group_log2   (group_log2),
      .group_pos    (group_pos),
      .row_best     (row_best),
      .row_pe       (row_pe),
      .step_valid   (row_step_valid),
      .step         (row_step),
      .offset_pass  (offset_pass),
      .offset_lo    (offset_lo),
      .sum_in_valid (sum_in_valid),
      .sum_in       (sum_in),
      .sum_out_valid(sum_out_valid),
      .sum_out_ready(sum_out_ready),
      .sum_out      (sum_out),
      .busy         (busy)
  );

  // one job as the bench sees it: the group's rows, this core's place and the timing
  typedef struct {
    string name;
    int    mode;
    int    rows;
    int    cols;
    int    width;
    int    extend;
    int    threshold;
    int    group_log2;
    int    position;
    int    period;
    int    passes;
    int    lo[$];
    int    first_step;
    int    late_pass;
    int    stall;
    int    ready_wait;
    int    abort_step;
  } tb_job_t;

  tb_job_t    job;
  ref_job_t   model_job;
  ref_row_t   rows           [];
  zdrop_sum_t expect_in      [];
  zdrop_sum_t expect_out     [];
  int         run_passes;
  int         errors = 0;
  int         checks = 0;
  int         drops_seen = 0;
  int         queue_peak;
  bit         verbose;

  task automatic fail(input string why);
    errors++;
    if (errors <= 20) $display("zdrop: %s: %s", job.name, why);
  endtask

  function automatic int pass_rows();
    return PES << job.group_log2;
  endfunction

  function automatic int clip(input int value);
    if (value > REF_SCORE_MAX) return REF_SCORE_MAX;
    if (value < REF_SCORE_MIN) return REF_SCORE_MIN;
    return value;
  endfunction

  // rows: computed where the cell lies in the window, H around a peak at band step peak
  function automatic void make_row(input int i, input int kind, input int peak_h, input int peak_m,
                                   input bit tie);
    int lo;
    int best_m;
    bit found;
    lo = job.lo[i/pass_rows()];
    rows[i].h = new[job.width];
    rows[i].e = new[job.width];
    rows[i].f = new[job.width];
    rows[i].ptr = new[job.width];
    rows[i].computed = new[job.width];
    found = 0;
    best_m = 0;
    for (int m = 0; m < job.width; m++) begin
      rows[i].computed[m] = kind != 2 && i < job.rows && i + lo + m >= 0 && i + lo + m < job.cols;
      rows[i].e[m] = REF_NEG_INF;
      rows[i].f[m] = REF_NEG_INF;
      rows[i].ptr[m] = 0;
      rows[i].h[m] = REF_NEG_INF;
      if (kind == 1 || !rows[i].computed[m]) continue;
      rows[i].h[m] = clip(peak_h - 1 - ((m * 7 + i) % 13));
      if (job.mode == REF_MODE_LOCAL && rows[i].h[m] < 0) rows[i].h[m] = 0;
    end
    if (kind != 0) return;
    for (int m = 0; m < job.width && !found; m++) begin
      if (rows[i].computed[m] && m >= peak_m) begin
        found  = 1;
        best_m = m;
      end
    end
    for (int m = job.width - 1; m >= 0 && !found; m--) begin
      if (rows[i].computed[m]) begin
        found  = 1;
        best_m = m;
      end
    end
    if (!found) return;
    rows[i].h[best_m] = clip(peak_h);
    if (tie) begin
      for (int m = best_m + 1; m < job.width; m++) begin
        if (rows[i].computed[m]) begin
          rows[i].h[m] = rows[i].h[best_m];
          break;
        end
      end
    end
  endfunction

  // the row best a PE hands: largest H, ties to the first band step, NEG_INF without a cell
  function automatic row_best_t pe_row_best(input int i);
    row_best_t best;
    bit found;
    int end_m;
    best = '0;
    best.valid = 1'b1;
    best.h = SCORE_NEG_INF;
    best.end_h = SCORE_NEG_INF;
    if (i >= job.rows) return best;
    found = 0;
    for (int m = 0; m < job.width; m++) begin
      if (rows[i].computed[m] && (!found || rows[i].h[m] > int'($signed(best.h)))) begin
        found = 1;
        best.h = score_t'(rows[i].h[m]);
        best.step = band_width_t'(m);
      end
    end
    end_m = job.cols - 1 - i - job.lo[i/pass_rows()];
    if (i == job.rows - 1 && end_m >= 0 && end_m < job.width && rows[i].computed[end_m])
      best.end_h = score_t'(rows[i].h[end_m]);
    return best;
  endfunction

  // the model's state as a summary
  function automatic zdrop_sum_t to_summary(input ref_zdrop_t z, input bit end_found,
                                            input ref_best_t end_cell, input int pass);
    zdrop_sum_t sum;
    sum = '0;
    sum.pass = pass_t'(pass);
    sum.best_found = z.best.found;
    if (z.best.found) begin
      sum.best_h   = score_t'(z.best.score);
      sum.best_row = qlen_t'(z.best.row);
      sum.best_col = tlen_t'(z.best.col);
    end
    sum.dropped = z.dropped;
    if (z.dropped) sum.drop_row = qlen_t'(z.drop_row);
    sum.end_found = end_found;
    sum.end_h = SCORE_NEG_INF;
    if (end_found && end_cell.found && end_cell.score != REF_NEG_INF) begin
      sum.end_h   = score_t'(end_cell.score);
      sum.end_col = tlen_t'(end_cell.col);
    end
    return sum;
  endfunction

  // summaries in and out of this core from the model, rows offered in row order
  function automatic void expected_summaries();
    ref_zdrop_t z;
    ref_best_t end_cell;
    ref_job_t end_job;
    int first;
    int total;
    int last_row;
    model_job.mode = job.mode;
    model_job.gap_extend = job.extend;
    model_job.zdrop = job.threshold;
    model_job.band_width = job.width;
    model_job.pass_rows = pass_rows();
    model_job.query.delete();
    model_job.target.delete();
    repeat (job.rows) model_job.query.push_back(0);
    repeat (job.cols) model_job.target.push_back(0);
    end_job = model_job;
    if (end_job.mode == REF_MODE_LOCAL) end_job.mode = REF_MODE_SEMI;
    end_cell.found = 0;
    end_cell.score = 0;
    last_row = job.rows - 1;
    for (int m = 0; m < job.width; m++) begin
      if (rows[last_row].computed[m])
        ref_best_offer(end_job, last_row, last_row + job.lo[last_row/pass_rows()] + m,
                       rows[last_row].h[m], end_cell);
    end
    ref_zdrop_start(z);
    expect_in = new[job.passes];
    expect_out = new[job.passes];
    total = job.passes * pass_rows();
    for (int i = 0; i <= total; i++) begin
      for (int p = 0; p < job.passes; p++) begin
        first = p * pass_rows() + job.position * PES;
        if (i == first)
          expect_in[p] = to_summary(z, last_row < i, end_cell, (job.position == 0) ? p - 1 : p);
        if (i == first + PES) expect_out[p] = to_summary(z, last_row < i, end_cell, p);
      end
      if (i < job.rows) ref_zdrop_offer(model_job, i, job.lo[i/pass_rows()], rows[i], z);
    end
    run_passes = job.passes;
    if (z.dropped) begin
      run_passes = z.drop_row / pass_rows() + 2;
      if (run_passes > job.passes) run_passes = job.passes;
      drops_seen++;
    end
  endfunction

  // job setup from a generated tb_job_t
  function automatic void size_job();
    job.passes = (job.rows + pass_rows() - 1) / pass_rows();
    if (job.period < job.width) job.period = job.width;
    if (job.period < 2 * pass_rows() + 8) job.period = 2 * pass_rows() + 8;
    while (job.lo.size() < job.passes) job.lo.push_back(job.lo.size() ? job.lo[$] : 0);
    rows = new[job.passes * pass_rows()];
  endfunction

  // leading rows of pass 0 whose ends fall before the first step hand nothing
  function automatic void clear_leading_rows();
    int first;
    first = job.position * PES;
    for (int k = 0; k < PES; k++) begin
      if (2 * k + job.width - 1 < job.first_step) make_row(first + k, 2, 0, 0, 0);
    end
  endfunction

  `include "msw_zdrop_sum_string.svh"

  // offsets of the passes, as the core's offset ring gives them
  int lo_table[64];
  assign offset_lo = band_off_t'(lo_table[offset_pass[5:0]]);

  // summaries out, taken after a random wait and checked against the model
  int sums_seen;
  int ready_count;

  always @(negedge clk) begin
    sum_out_ready <= 1'b0;
    if (rst_n && sum_out_valid) begin
      if (ready_count >= job.ready_wait) begin
        sum_out_ready <= 1'b1;
        ready_count   <= 0;
      end else begin
        ready_count <= ready_count + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && sum_out_valid && sum_out_ready) begin
      checks++;
      if (sums_seen >= run_passes) begin
        fail($sformatf("summary %0d beyond the %0d passes run", sums_seen, run_passes));
      end else if (sum_out !== expect_out[sums_seen]) begin
        fail($sformatf(
             "pass %0d summary\n  seen     %s\n  expected %s",
             sums_seen,
             summary_string(
                 sum_out
             ),
             summary_string(
                 expect_out[sums_seen]
             )
             ));
      end else if (verbose) begin
        $display("zdrop: %s: %s", job.name, summary_string(sum_out));
      end
      sums_seen++;
    end
    if (rst_n && int'(u_unit.queue_level) > queue_peak) queue_peak = int'(u_unit.queue_level);
  end

  // the step sequence of one core, with the wrap hold and the summaries in
  task automatic run_job();
    int s;
    int last_step;
    int next_in;
    int in_due;
    int idle;
    int ended;
    int r;
    int delay[];
    int wait_in;
    start <= 1'b0;
    queue_peak  = 0;
    sums_seen   = 0;
    ready_count = 0;
    foreach (lo_table[p]) lo_table[p] = (p < job.lo.size()) ? job.lo[p] : 0;
    delay = new[job.passes];
    foreach (delay[p]) begin
      delay[p] = $urandom_range(0, 2 * job.period - 1);
      if (p == job.late_pass) delay[p] = 2 * job.period - 1;
    end

    mode <= (job.mode == REF_MODE_LOCAL) ? MODE_LOCAL :
        (job.mode == REF_MODE_GLOBAL) ? MODE_GLOBAL : MODE_SEMI;
    gap_extend <= penalty_t'(job.extend);
    zdrop <= zdrop_t'(job.threshold);
    query_len <= qlen_t'(job.rows);
    target_len <= tlen_t'(job.cols);
    band_width <= band_width_t'(job.width);
    passes <= pass_t'(job.passes);
    period <= period_t'(job.period);
    group_log2 <= 3'(job.group_log2);
    group_pos <= core_id_t'(job.position);
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
    repeat (2) @(negedge clk);

    // The pass controller counts to the last step whatever it skips, so a one-pass job whose
    // drawn skip passes its last step still offers that step, and the unit sees the pass end.
    last_step = (run_passes - 1) * job.period + 2 * (PES - 1) + job.width - 1;
    s = (job.first_step > last_step) ? last_step : job.first_step;
    next_in = (job.position == 0) ? 1 : 0;
    wait_in = 0;
    idle = 0;
    while ((s <= last_step || next_in < run_passes) && idle < WATCHDOG &&
           !(job.abort_step >= 0 && s >= job.abort_step)) begin
      // summaries in: the previous core's after a delay, the first core's after its own
      sum_in_valid <= 1'b0;
      if (next_in < run_passes) begin
        if (job.position == 0) begin
          if (sums_seen >= next_in) wait_in++;
          in_due = wait_in > delay[next_in] % 64;
        end else begin
          in_due = s >= next_in * job.period + delay[next_in];
        end
        if (in_due) begin
          sum_in_valid <= 1'b1;
          sum_in <= expect_in[next_in];
          next_in++;
          wait_in = 0;
        end
      end

      // the wrap to pass p+2 waits for the summary of pass p, and the first core for its event
      pe_best <= '0;
      step_valid <= 1'b0;
      r = s / job.period;
      if (r >= 2 && r < run_passes && (sums_seen < r - 1 || (job.position == 0 && next_in < r)))
      begin
        idle++;
      end else if ($urandom_range(0, 99) < job.stall) begin
        idle++;
      end else begin
        r = s - (job.width - 1);
        if (s <= last_step) begin
          step_valid <= 1'b1;
          step <= (STEP_W + 1)'(s);
          if (r >= 0 && (r % job.period) % 2 == 0 && (r % job.period) / 2 < PES &&
              r / job.period < run_passes) begin
            pe_best[(r%job.period)/2] <= pe_row_best((r / job.period) * pass_rows() +
                                                     job.position * PES + (r % job.period) / 2);
          end
        end
        s++;
        idle = 0;
      end
      @(negedge clk);
    end
    pe_best <= '0;
    step_valid <= 1'b0;
    sum_in_valid <= 1'b0;

    // an abort clears the job, and nothing of it comes out afterwards
    if (job.abort_step >= 0) begin
      clear <= 1'b1;
      @(negedge clk);
      clear <= 1'b0;
      repeat (20) begin
        @(negedge clk);
        if (sum_out_valid || busy) fail("summary or work left after the abort");
      end
      return;
    end

    ended = 0;
    while (sums_seen < run_passes && ended < WATCHDOG) begin
      @(negedge clk);
      ended++;
    end
    repeat (4) @(negedge clk);
    if (idle >= WATCHDOG || ended >= WATCHDOG)
      fail($sformatf("no progress for %0d cycles at step %0d", WATCHDOG, s));
    if (sums_seen != run_passes)
      fail($sformatf("%0d summaries for the %0d passes run", sums_seen, run_passes));
    if (busy) fail("busy after the last summary");
    if (verbose) $display("zdrop: %s: queue peak %0d", job.name, queue_peak);
  endtask

  // random jobs
  function automatic void random_job(input int n);
    bit far;
    int level;
    int kind;
    int peak_m;
    job.name = $sformatf("random %0d", n);
    job.mode = $urandom_range(0, 2);
    job.group_log2 = $urandom_range(0, 2);
    job.position = $urandom_range(0, (1 << job.group_log2) - 1);
    job.width = $urandom_range(4, 48);
    job.rows = $urandom_range(1, 5 * pass_rows());
    job.cols = job.rows + $urandom_range(0, 60);
    job.extend = ($urandom_range(0, 9) == 0) ? $urandom_range(100, 255) : $urandom_range(1, 6);
    job.threshold = ($urandom_range(0, 9) == 0) ? $urandom_range(1000, 65535) :
        $urandom_range(1, 60);
    job.lo.delete();
    job.lo.push_back(-int'($urandom_range(0, job.width - 1)));
    far = $urandom_range(0, 3) == 0;
    if (far) begin
      job.lo[0] = $urandom_range(0, 400);
      job.cols  = job.rows + 4000;
    end
    for (int p = 1; p < 8; p++) begin
      job.lo.push_back(job.lo[$] + (far ? $urandom_range(0, 800) - 400 : $urandom_range(0, 4) - 2));
      if (job.lo[$] < 0) job.lo[$] = 0;
    end
    job.stall = $urandom_range(0, 30);
    job.ready_wait = $urandom_range(0, 6);
    job.late_pass = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 4) : -1;
    job.abort_step = -1;
    job.first_step = 0;
    job.period = 2 * pass_rows() + $urandom_range(8, 48);
    size_job();
    peak_m = $urandom_range(0, job.width - 1);
    level  = (job.mode == REF_MODE_LOCAL) ? $urandom_range(0, 200) : -int'($urandom_range(0, 500));
    for (int i = 0; i < job.passes * pass_rows(); i++) begin
      level += $urandom_range(0, 12) - 5;
      if ($urandom_range(0, 150) == 0) level -= $urandom_range(20, 120);
      if (far && $urandom_range(0, 20) == 0) level -= $urandom_range(200, 3000);
      kind = $urandom_range(0, 30);
      kind = (kind == 0) ? 1 : (kind == 1) ? 2 : 0;
      peak_m += $urandom_range(0, 2) - 1;
      if ($urandom_range(0, 30) == 0) peak_m = $urandom_range(0, job.width - 1);
      if (peak_m < 0) peak_m = 0;
      if (peak_m >= job.width) peak_m = job.width - 1;
      make_row(i, kind, level, peak_m, $urandom_range(0, 9) == 0);
    end
    if ($urandom_range(0, 3) == 0) begin
      job.first_step = $urandom_range(0, 2 * PES + job.width + 2);
      clear_leading_rows();
    end
  endfunction

  // directed jobs on one core of 64 columns unless said, rows given as peaks
  function automatic void directed_job(input string name, input int mode, input int rows_count,
                                       input int extend, input int threshold);
    job.name = name;
    job.mode = mode;
    job.group_log2 = 0;
    job.position = 0;
    job.width = 8;
    job.rows = rows_count;
    job.cols = rows_count + 64;
    job.extend = extend;
    job.threshold = threshold;
    job.period = 0;
    job.lo.delete();
    job.lo.push_back(0);
    job.stall = 10;
    job.ready_wait = 1;
    job.late_pass = -1;
    job.abort_step = -1;
    job.first_step = 0;
    size_job();
    for (int i = 0; i < job.passes * pass_rows(); i++) make_row(i, 1, 0, 0, 0);
  endfunction

  task automatic run_checked();
    int errors_before;
    errors_before = errors;
    expected_summaries();
    run_job();
    if (verbose || errors != errors_before)
      $display(
          "zdrop: %s: %0d passes run of %0d, %0s",
          job.name,
          run_passes,
          job.passes,
          (errors == errors_before) ? "ok" : "FAILED"
      );
  endtask

  task automatic directed_tests();
    int n;
    int r;
    // a drop: B of 14 on diagonal 0, 14 - 5 - 0 above Z = 5 at row 5
    directed_job("drop", REF_MODE_LOCAL, 3 * PES, 1, 5);
    make_row(0, 0, 10, 0, 0);
    make_row(1, 0, 12, 0, 0);
    make_row(2, 0, 14, 0, 0);
    make_row(3, 0, 13, 0, 0);
    make_row(4, 0, 11, 0, 0);
    make_row(5, 0, 5, 0, 0);
    for (int i = 6; i < job.rows; i++) make_row(i, 0, 40, 3, 0);
    run_checked();
    if (!expect_out[0].dropped || expect_out[0].drop_row != 5) fail("model: no drop at row 5");

    // no drop with a high Z, rows falling steadily
    directed_job("high Z", REF_MODE_GLOBAL, 4 * PES, 2, 65535);
    for (int i = 0; i < job.rows; i++) make_row(i, 0, 1000 - 200 * (i % 40), i % 8, 0);
    run_checked();
    if (expect_out[job.passes-1].dropped) fail("model: high Z dropped");

    // a tie with H_B keeps B, and the next row is measured from B's diagonal
    directed_job("tie", REF_MODE_SEMI, 2 * PES, 1, 5);
    make_row(0, 0, 10, 0, 0);
    make_row(1, 0, 10, 2, 0);
    make_row(2, 0, 4, 0, 0);
    run_checked();
    if (expect_out[0].drop_row != 2 || expect_out[0].best_row != 0) fail("model: tie case");

    // rows at NEG_INF and rows without a cell are skipped, before and after B
    directed_job("skipped rows", REF_MODE_SEMI, 2 * PES, 1, 5);
    make_row(2, 0, -20, 1, 0);
    make_row(3, 1, 0, 0, 0);
    make_row(4, 2, 0, 0, 0);
    make_row(5, 0, -25, 1, 0);
    make_row(7, 0, -26, 1, 0);
    for (int i = 8; i < job.rows; i++) make_row(i, (i % 2) + 1, 0, 0, 0);
    run_checked();

    // e = 255 and Z = 65535 across passes whose offsets are thousands of columns apart
    directed_job("large e times distance", REF_MODE_GLOBAL, 3 * PES, 255, 65535);
    job.cols = 16000;
    job.lo   = '{3000, 7000, 0};
    make_row(0, 0, 500000, 0, 0);
    make_row(PES, 0, -500000, 0, 0);
    make_row(2 * PES, 0, -500000, 0, 0);
    for (int i = 0; i < job.rows; i++) begin
      if (i != 0 && i != PES && i != 2 * PES) make_row(i, 1, 0, 0, 0);
    end
    run_checked();
    if (expect_out[2].drop_row != 2 * PES) fail("model: large case did not drop in pass 2");

    // the extremes: full score range, e = 255 and a distance of 30,000 keep the row
    directed_job("largest product", REF_MODE_SEMI, 2 * PES, 255, 1);
    job.cols = 32767;
    job.lo   = '{0, 30000};
    make_row(0, 0, REF_SCORE_MAX, 0, 0);
    make_row(PES, 0, REF_SCORE_MIN, 0, 0);
    make_row(PES + 1, 0, REF_SCORE_MIN, 7, 0);
    run_checked();

    // at a distance of 300, 1000 - 90 - 900 equals Z and keeps the row, and 89 drops
    directed_job("boundary at a long distance", REF_MODE_SEMI, 2 * PES, 3, 10);
    job.cols = 1000;
    job.lo = '{0, 300};
    make_row(0, 0, 1000, 0, 0);
    for (int i = 1; i < job.rows; i++) make_row(i, 1, 0, 0, 0);
    make_row(PES, 0, 90, 0, 0);
    make_row(PES + 1, 0, 89, 0, 0);
    run_checked();
    if (expect_out[1].drop_row != PES + 1) fail("model: boundary case did not drop at its row");

    // a drop in the first row after B, in every mode
    for (int m = 0; m < 3; m++) begin
      directed_job($sformatf("drop after B, mode %0d", m), m, 2 * PES, 3, 7);
      make_row(0, 0, 50, 4, 0);
      make_row(1, 0, 42, 4, 0);
      for (int i = 2; i < job.rows; i++) make_row(i, 0, 60 + i, 4, 0);
      run_checked();
    end

    // every row of a pass skipped: NEG_INF rows, and rows the step sequence skips
    directed_job("pass of NEG_INF rows", REF_MODE_GLOBAL, 4 * PES, 1, 5);
    for (int i = 0; i < job.rows; i++) make_row(i, (i / PES == 1) ? 1 : 0, 10 - (i % 3), 0, 0);
    run_checked();
    for (int g = 0; g < 2; g++) begin
      directed_job($sformatf("pass skipped by the first step, %0d", g), REF_MODE_SEMI, 3 * PES, 1,
                   5);
      for (int i = 0; i < job.rows; i++) make_row(i, 0, 3 * i, 2, 0);
      job.first_step = 2 * (PES - 1) + job.width + g * 2;
      clear_leading_rows();
      run_checked();
    end

    // a one-pass job whose skip covers every row still gives its summary
    directed_job("one pass skipped by the first step", REF_MODE_SEMI, PES, 1, 5);
    for (int i = 0; i < job.rows; i++) make_row(i, 0, 3 * i, 2, 0);
    job.first_step = 2 * (PES - 1) + job.width;
    clear_leading_rows();
    run_checked();
    if (!expect_out[0].end_found || expect_out[0].best_found) fail("model: one-pass skip case");

    // rows after the drop row would replace B and drop again, and change nothing
    directed_job("after the drop", REF_MODE_SEMI, 3 * PES - 3, 1, 4);
    make_row(0, 0, 30, 2, 0);
    make_row(1, 0, 20, 2, 0);
    make_row(2, 0, 500, 2, 0);
    make_row(3, 0, 10, 2, 0);
    for (int i = 4; i < job.rows; i++) make_row(i, 0, (i % 2) ? 900 : -900, i % 8, 0);
    run_checked();
    if (expect_out[0].drop_row != 1) fail("model: drop not at row 1");

    // a summary in arrives at the last moment, so the queue holds two passes of rows
    for (int g = 1; g < 3; g++) begin
      directed_job($sformatf("late summary, group %0d", 1 << g), REF_MODE_LOCAL,
                   5 << (PES_LOG2 + g), 1, 1000);
      job.group_log2 = g;
      job.position = 1;
      job.stall = 0;
      job.ready_wait = 0;
      job.late_pass = 1;
      size_job();
      for (int i = 0; i < job.passes * pass_rows(); i++) make_row(i, 0, 100 + (i % 5), i % 8, 0);
      run_checked();
      if (queue_peak < 2 * PES) begin
        fail($sformatf("queue peak %0d below %0d", queue_peak, 2 * PES));
      end
      $display("zdrop: %s: queue peak %0d of %0d", job.name, queue_peak, 2 * PES);
    end

    // an abort in the second pass, then the same job again from the empty summary
    for (int a = 0; a < 2; a++) begin
      directed_job($sformatf("abort, %0d", a), REF_MODE_GLOBAL, 6 << (PES_LOG2 + 1), 1, 30);
      job.group_log2 = 1;
      job.position   = a;
      size_job();
      for (int i = 0; i < job.passes * pass_rows(); i++) make_row(i, 0, 40 + (i % 9), i % 8, 0);
      job.abort_step = job.period + job.period / 2;
      run_checked();
      job.name = $sformatf("after the abort, %0d", a);
      job.abort_step = -1;
      run_checked();
    end

    // end entries: semi-global best of row Nq-1 and the global corner, inside a core and pass
    for (int m = 1; m < 3; m++) begin
      for (int v = 0; v < 4; v++) begin
        directed_job($sformatf("end entry, mode %0d, case %0d", m, v), m, 2 * PES + 5 + v, 1,
                     65535);
        job.group_log2 = 1;
        job.position   = v % 2;
        size_job();
        for (int i = 0; i < job.passes * pass_rows(); i++) make_row(i, 0, 200 - i, i % 8, v == 3);
        n = job.rows - 1;
        if (v == 1) make_row(n, 1, 0, 0, 0);
        if (v == 2) begin
          job.lo[n/pass_rows()] = job.cols - n;
          for (int i = (n / pass_rows()) * pass_rows(); i < job.passes * pass_rows(); i++)
          make_row(i, 0, 150, 3, 0);
        end
        run_checked();
        r = int'(expect_out[job.passes-1].end_h);
        if (!expect_out[job.passes-1].end_found) fail("model: no end entry in the last pass");
      end
    end
  endtask

  initial begin
    string test;
    string name;
    int jobs;
    start = 0;
    clear = 0;
    pe_best = '0;
    step_valid = 0;
    step = '0;
    sum_in_valid = 0;
    sum_in = '0;
    job.lo = '{0};
    job.ready_wait = 0;
    run_passes = 0;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 20;
    if (!$value$plusargs("name=%s", name)) name = $sformatf("zdrop_%s", test);
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    if (test == "directed") begin
      directed_tests();
    end else begin
      for (int n = 0; n < jobs; n++) begin
        random_job(n);
        run_checked();
      end
      if (drops_seen == 0 || drops_seen == jobs) begin
        $display("zdrop: %0d of %0d jobs dropped, the draw reached one outcome only", drops_seen,
                 jobs);
        errors++;
      end
    end

    $display("zdrop: %0d summaries checked, %0d jobs dropped", checks, drops_seen);
    if (errors == 0 && checks != 0) begin
      $display("TEST %s PASS", name);
    end else begin
      $display("TEST %s FAIL %0d mismatches at %0d PEs", name, errors, PES);
      $error("zdrop test failed");
    end
    $finish;
  end

endmodule
