module lane_harness
  import msw_pkg::*;
  import msw_wave_pkg::*;
  import msw_ref_pkg::*;
#(
    parameter int PES = 16
) (
    input logic clk,
    input logic rst_n
);

  localparam int INDEX_W = $clog2(PES);

  logic                               advance_next;
  logic                               init;
  logic signed  [           STEP_W:0] init_step;
  band_width_t                        band_width;
  mode_e                              mode;
  penalty_sum_t                       gap_open_extend;
  penalty_t                           gap_extend;
  token_t                             head_token;
  score_t                             head_h;
  score_t                             head_f;
  wave_col_t                          head_col;
  score_t                             head_edge_h;
  score_t                             head_edge_f;
  logic                               load_valid;
  logic                               load_active;
  logic         [        INDEX_W-1:0] load_index;
  row_load_t                          load_data;
  logic                               load_ready;
  logic                               tail_valid;
  wave_cell_t                         tail_cell;
  token_t                             tail_token;
  logic         [      PES*PTR_W-1:0] ptr_word;
  logic         [            PES-1:0] ptr_mask;
  logic                               best_valid;
  pe_best_t                           best;
  logic         [        INDEX_W-1:0] best_index;
  logic         [PERF_PE_COUNT_W-1:0] perf_cells;
  logic         [PERF_PE_COUNT_W-1:0] perf_active;
  row_best_t                          row_best;
  logic         [        INDEX_W-1:0] row_pe;
  logic                               row_step_valid;
  logic signed  [           STEP_W:0] row_step;
  logic                               unused_rows;
  assign unused_rows = ^{row_best, row_pe, row_step_valid, row_step};

  msw_lane_array #(
      .PES(PES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance_next   (advance_next),
      .init           (init),
      .init_step      (init_step),
      .band_width     (band_width),
      .mode           (mode),
      .zdrop          (1'b0),
      .step           ('0),
      .stop           (1'b0),
      .stop_pass      (1'b0),
      .stop_all       (1'b0),
      .gap_open_extend(gap_open_extend),
      .gap_extend     (gap_extend),
      .head_token     (head_token),
      .head_h         (head_h),
      .head_f         (head_f),
      .head_col       (head_col),
      .head_edge_h    (head_edge_h),
      .head_edge_f    (head_edge_f),
      .load_valid     (load_valid),
      .load_active    (load_active),
      .load_index     (load_index),
      .load_data      (load_data),
      .load_ready     (load_ready),
      .tail_valid     (tail_valid),
      .tail_cell      (tail_cell),
      .tail_token     (tail_token),
      .ptr_word       (ptr_word),
      .ptr_mask       (ptr_mask),
      .best_valid     (best_valid),
      .best           (best),
      .best_index     (best_index),
      .row_best       (row_best),
      .row_pe         (row_pe),
      .row_step_valid (row_step_valid),
      .row_step       (row_step),
      .perf_cells     (perf_cells),
      .perf_active    (perf_active)
  );

  initial begin
    advance_next = 0;
    init = 0;
    init_step = '0;
    load_valid = 0;
    load_active = 0;
    load_index = '0;
    load_data = '0;
    head_token = '0;
    head_h = SCORE_NEG_INF;
    head_f = SCORE_NEG_INF;
    head_col = '0;
    head_edge_h = SCORE_NEG_INF;
    head_edge_f = SCORE_NEG_INF;
  end

  // job and schedule of the running job
  ref_job_t job;
  ref_dp_t  dp;
  int       rows;
  int       cols;
  int       width;
  int       period;
  int       passes;
  int       step_begin;
  int       step_end;
  int       errors;
  longint   cells_seen;
  longint   perf_cells_sum;

  // last row of each pass as it left the array, after the spill code
  int       spill_h        [];
  int       spill_f        [];
  int       spill_base     [];

  function automatic wave_col_t column(input int j);
    wave_col_t col;
    col.valid  = (j >= 0) && (j < cols);
    col.zero   = (j == 0);
    col.minus1 = (j == -1);
    col.last   = (j == cols - 1);
    col.base   = col.valid ? base_t'(ref_base(job.target[j])) : BASE_N;
    return col;
  endfunction

  function automatic token_t head_schedule(input int step);
    token_t token;
    int pass;
    int phase;
    token = '0;
    if (step < 0) return token;
    pass  = step / period;
    phase = step - pass * period;
    if (pass >= passes) return token;
    token.in_band = phase < width;
    token.first = phase == 0;
    token.last = phase == width - 1;
    token.turn = token.first && (pass > 0);
    token.job_end = token.last && (pass == passes - 1);
    return token;
  endfunction

  // spill cell code: F rebuilt from H and a clamped difference
  function automatic int spill_f_round_trip(input int h, input int f);
    longint diff;
    if (h == REF_NEG_INF || f == REF_NEG_INF) return REF_NEG_INF;
    diff = longint'(h) - longint'(f);
    if (diff > 510) return REF_NEG_INF;
    return h - int'(diff);
  endfunction

  // element e of the row above pass p
  task automatic element(input int pass, input int e, output int h, output int f,
                         output wave_col_t col);
    int j;
    j   = pass * PES - 1 + job.band_lo + e;
    col = column(j);
    if (pass == 0) begin
      h = ref_boundary_h(job, -1, j);
      f = REF_NEG_INF;
    end else begin
      h = spill_h[(pass-1)*width+e];
      f = spill_f[(pass-1)*width+e];
    end
  endtask

  function automatic row_load_t row_values(input int pass, input int k);
    row_load_t values;
    int i;
    int last_row;
    int q;
    i = pass * PES + k;
    last_row = ref_min(rows - 1, cols - 1 - job.band_lo);
    q = (i < rows) ? ref_base(job.query[i]) : 4;
    for (int t = 0; t < 5; t++) values.profile[t] = subst_t'(job.matrix[q*5+t]);
    values.edge_col  = column(i + job.band_lo + width - 1);
    values.column_h  = (i < rows) ? score_t'(ref_boundary_h(job, i, -1)) : SCORE_NEG_INF;
    values.row_valid = i < rows;
    values.row_last  = i == rows - 1;
    values.row_final = (i <= last_row) && (i + PES > last_row);
    values.row_cells = 1'b0;
    values.row_end   = 1'b0;
    return values;
  endfunction

  function automatic int first_step(input bit capped);
    int first;
    first = capped ? width : 1 << 30;
    for (int k = 0; k < PES && k < rows; k++) begin
      for (int m = 0; m < width; m++) begin
        if (ref_computed(job, k, k + job.band_lo + m)) begin
          if (2 * k + m < first) first = 2 * k + m;
          break;
        end
      end
    end
    return first;
  endfunction

  task automatic fail(input string why);
    errors++;
    if (errors <= 10) $display("lane%0d: %s", PES, why);
  endtask

  // pointer word and last PE of a finished step
  task automatic check_step(input int step);
    int pass;
    int m;
    int i;
    int index;
    int expect_h;
    for (int k = 0; k < PES; k++) begin
      pass = -1;
      m = 0;
      for (int p = 0; p < passes; p++) begin
        if (step - p * period - 2 * k >= 0 && step - p * period - 2 * k < width) begin
          pass = p;
          m = step - p * period - 2 * k;
        end
      end
      i = pass * PES + k;
      if (pass < 0 || i >= rows) begin
        if (ptr_mask[k]) fail($sformatf("step %0d PE %0d: mask set outside the rows", step, k));
        continue;
      end
      index = i * width + m;
      if (ptr_mask[k] !== dp.computed[index]) begin
        fail($sformatf(
             "step %0d PE %0d cell (%0d,%0d): mask %0b expected %0b",
             step,
             k,
             i,
             m,
             ptr_mask[k],
             dp.computed[index]
             ));
      end else if (ptr_mask[k]) begin
        cells_seen++;
        if (ptr_word[k*PTR_W+:PTR_W] !== dp.ptr[index][3:0]) begin
          fail($sformatf(
               "step %0d cell (%0d,%0d): pointer %h expected %h",
               step,
               i,
               m,
               ptr_word[k*PTR_W+:PTR_W],
               dp.ptr[index]
               ));
        end
      end
    end

    // last PE row goes to the spill
    pass = (step - 2 * (PES - 1)) / period;
    m = step - 2 * (PES - 1) - pass * period;
    if (step >= 2 * (PES - 1) && m < width && pass < passes) begin
      i = pass * PES + PES - 1;
      index = i * width + m;
      expect_h = REF_NEG_INF;
      if (i < rows && dp.computed[index]) expect_h = dp.h[index];
      else if (i < rows && i + job.band_lo + m == -1) expect_h = ref_boundary_h(job, i, -1);
      if (int'($signed(tail_cell.h)) != expect_h) begin
        fail($sformatf(
             "step %0d last row cell (%0d,%0d): H %0d expected %0d",
             step,
             i,
             m,
             $signed(
                 tail_cell.h
             ),
             expect_h
             ));
      end
      if (i < rows && dp.computed[index] && int'($signed(tail_cell.f)) != dp.f[index]) begin
        fail($sformatf(
             "step %0d last row cell (%0d,%0d): F %0d expected %0d",
             step,
             i,
             m,
             $signed(
                 tail_cell.f
             ),
             dp.f[index]
             ));
      end
      spill_h[pass*width+m] = $signed(tail_cell.h);
      spill_f[pass*width+m] = spill_f_round_trip($signed(tail_cell.h), $signed(tail_cell.f));
      spill_base[pass*width+m] = tail_cell.base;
    end
  endtask

  task automatic run_job(input ref_job_t new_job, input int stall_permille, input string name,
                         input bit late_start = 0);
    ref_result_t expect_best;
    int          step;
    int          issue_step;
    logic        advancing;
    int          load_pass;
    int          load_pe;
    int          loaded      [];
    int          h;
    int          f;
    wave_col_t   col;
    int          turn_pe;
    int          turn_pass;
    int          ok;
    int          best_row;
    int          best_col;
    int          guard;

    job = new_job;
    rows = job.query.size();
    cols = job.target.size();
    width = job.band_width;
    period = ref_max(width, 2 * PES + wrap_margin(0));
    passes = (rows + PES - 1) / PES;
    step_end = (passes - 1) * period + 2 * (PES - 1) + width - 1;
    step_begin = ref_min(first_step(1), width) - 5;

    // start the schedule past PEs whose pass 0 band holds no cell
    if (late_start && first_step(0) < (1 << 30)) step_begin = first_step(0) - 5;
    ref_fill(job, dp);
    ref_best(job, dp, expect_best);
    errors = 0;
    cells_seen = 0;
    perf_cells_sum = 0;
    spill_h = new[passes * width];
    spill_f = new[passes * width];
    spill_base = new[passes * width];
    loaded = new[PES];
    foreach (spill_h[n]) begin
      spill_h[n] = REF_NEG_INF;
      spill_f[n] = REF_NEG_INF;
    end

    // job start and the first pass loaded straight into the active values
    @(negedge clk);
    band_width = band_width_t'(width);
    mode = mode_e'(job.mode);
    gap_open_extend = penalty_sum_t'(job.gap_open + job.gap_extend);
    gap_extend = penalty_t'(job.gap_extend);
    init_step = (STEP_W + 1)'(step_begin);
    init = 1;
    @(negedge clk);
    init = 0;
    for (int k = 0; k < PES; k++) begin
      load_valid  = 1;
      load_active = 1;
      load_index  = INDEX_W'(k);
      load_data   = row_values(0, k);
      loaded[k]   = 0;
      @(negedge clk);
    end
    load_valid = 0;
    load_active = 0;
    load_pass = 1;
    load_pe = 0;
    load_index = '0;

    step = step_begin;
    issue_step = step_begin;
    advancing = 0;
    guard = 0;
    while (step <= step_end) begin
      // a step ran at the last edge
      if (advancing) begin
        check_step(step);
        step++;
      end
      advancing = advance_next;
      if (advancing) perf_cells_sum += perf_cells;

      // head of the array for the next step
      head_token = head_schedule(step + 2);
      head_h = SCORE_NEG_INF;
      head_f = SCORE_NEG_INF;
      for (int p = 0; p < passes; p++) begin
        if (step + 1 - p * period >= 0 && step + 1 - p * period < width) begin
          element(p, step + 1 - p * period, h, f, col);
          head_h = score_t'(h);
          head_f = score_t'(f);
        end
        if (step + 2 - p * period >= 0 && step + 2 - p * period < width) begin
          element(p, step + 2 - p * period, h, f, col);
          head_col = col;
        end
      end
      head_edge_h = (step < period) ? score_t'(ref_boundary_h(job, -1, job.band_lo + width - 1)) :
          SCORE_NEG_INF;

      // shadow loads, one PE a cycle once its shadow is free
      if (load_valid) begin
        loaded[load_pe] = load_pass;
        load_pe++;
        if (load_pe == PES) begin
          load_pe = 0;
          load_pass++;
        end
      end
      load_valid = 0;
      load_index = INDEX_W'(load_pe);
      #1;
      if (load_pass < passes && load_ready) begin
        load_valid = 1;
        load_data  = row_values(load_pass, load_pe);
      end

      // advance unless a PE would turn to a pass it has not loaded
      issue_step = step + (advancing ? 1 : 0);
      ok = (issue_step <= step_end) && ($urandom_range(0, 999) >= stall_permille);
      turn_pass = (issue_step + 1) / period;
      turn_pe = (issue_step + 1 - turn_pass * period) / 2;
      if (turn_pass > 0 && turn_pass < passes && ((issue_step + 1 - turn_pass * period) % 2 == 0) && turn_pe < PES &&
          loaded[turn_pe] < turn_pass) begin
        ok = 0;
      end
      advance_next = ok;
      @(negedge clk);
      guard++;
      if (guard > 50 * (step_end - step_begin + 100)) begin
        fail($sformatf(
             "no progress at step %0d of %0d, load pass %0d PE %0d ready %0b",
             step,
             step_end,
             load_pass,
             load_pe,
             load_ready
             ));
        break;
      end
    end
    advance_next = 0;
    load_valid   = 0;

    // best cell after the tree settles
    while (!best_valid) @(negedge clk);
    best_row = best.pass * PES + int'(best_index);
    best_col = best_row + job.band_lo + int'(best.step);
    if (best.valid !== (expect_best.end_row >= 0)) begin
      fail($sformatf("best found %0b expected %0b", best.valid, expect_best.end_row >= 0));
    end else if (best.valid) begin
      if (best_row != expect_best.end_row || best_col != expect_best.end_col || int'($signed(
              best.score
          )) != (expect_best.empty ? 0 : expect_best.score)) begin
        fail($sformatf(
             "best %0d at (%0d,%0d) expected %0d at (%0d,%0d)",
             $signed(
                 best.score
             ),
             best_row,
             best_col,
             expect_best.score,
             expect_best.end_row,
             expect_best.end_col
             ));
      end
    end
    if (cells_seen != ref_computed_cells(job)) begin
      fail($sformatf("%0d pointers seen, %0d cells computed", cells_seen, ref_computed_cells(job)));
    end
    if (errors != 0) $display("lane%0d: job %s failed (%0d errors)", PES, name, errors);
  endtask

endmodule
