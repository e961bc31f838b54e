package msw_ref_pkg;

  // The functions that fill, score or count a whole job are kept out of line (no_inline_task),
  // because the coverage build inlines every call, and a bench that calls them from dozens of
  // places otherwise compiles a process of millions of lines.

  localparam int REF_NEG_INF = -524288;
  localparam int REF_SCORE_MAX = 524287;
  localparam int REF_SCORE_MIN = -524287;

  localparam int REF_MODE_LOCAL = 0;
  localparam int REF_MODE_GLOBAL = 1;
  localparam int REF_MODE_SEMI = 2;

  localparam int REF_SRC_ZERO = 0;
  localparam int REF_SRC_DIAG = 1;
  localparam int REF_SRC_E = 2;
  localparam int REF_SRC_F = 3;

  localparam int REF_OP_M = 0;
  localparam int REF_OP_I = 1;
  localparam int REF_OP_D = 2;
  localparam int REF_OP_S = 4;

  localparam int REF_MAX_BAND_SHIFT = 64;

  typedef struct {
    int mode;
    int gap_open, gap_extend;
    int matrix[25];
    int band_lo, band_width;
    byte unsigned query[$];
    byte unsigned target[$];
    // band_shift above 0 needs pass_rows, the rows of one pass (group size times PEs)
    int band_shift;
    int pass_rows;
    // z-drop threshold, 0 off
    int zdrop;
  } ref_job_t;

  typedef struct {
    int rows, width;
    int h[], e[], f[];
    byte unsigned ptr[];
    bit computed[];
    int lo[];
    int pass_lo[$];
  } ref_dp_t;

  typedef struct {
    int score;
    int query_start, query_end, target_start, target_end;
    bit empty;
    int end_row, end_col;
    int unsigned cigar[$];
    bit dropped;
    int drop_row;
  } ref_result_t;

  // one row of the band, index m
  typedef struct {
    int h[], e[], f[];
    byte unsigned ptr[];
    bit computed[];
  } ref_row_t;

  typedef enum int {
    WALK_H,
    WALK_E,
    WALK_F
  } ref_walk_state_e;

  // running best cell
  typedef struct {
    bit found;
    int score;
    int row,   col;
  } ref_best_t;

  // offsets of an adaptive job, filled in as its decision rows are computed
  typedef struct {
    int step;
    int passes;
    int pass_lo[$];
  } ref_band_t;

  // score arithmetic

  function automatic int ref_sat(input longint value);
    if (value > REF_SCORE_MAX) return REF_SCORE_MAX;
    if (value < REF_SCORE_MIN) return REF_SCORE_MIN;
    return int'(value);
  endfunction

  function automatic int ref_sub(input int a, input int penalty);
    if (a == REF_NEG_INF) return REF_NEG_INF;
    return ref_sat(longint'(a) - longint'(penalty));
  endfunction

  function automatic int ref_add(input int a, input int subst);
    if (a == REF_NEG_INF) return REF_NEG_INF;
    return ref_sat(longint'(a) + longint'(subst));
  endfunction

  function automatic int ref_max(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int ref_min(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // geometry

  function automatic int ref_base(input byte unsigned code);
    return (code > 4) ? 4 : int'(code);
  endfunction

  function automatic int ref_subst(const ref ref_job_t job, input int i, input int j);
    return job.matrix[ref_base(job.query[i])*5+ref_base(job.target[j])];
  endfunction

  function automatic bit ref_computed(const ref ref_job_t job, input int i, input int j);
    return ref_computed_at(job, job.band_lo, i, j);
  endfunction

  // cell (i, j) against the offset of the pass that holds row i
  function automatic bit ref_computed_at(const ref ref_job_t job, input int lo, input int i,
                                         input int j);
    int m;
    m = j - i - lo;
    return i >= 0 && i < job.query.size() && j >= 0 && j < job.target.size() &&
        m >= 0 && m < job.band_width;
  endfunction

  function automatic int ref_boundary_value(const ref ref_job_t job, input int i, input int j);
    longint gap_cost;
    if (i == -1 && j == -1) return 0;
    if (i == -1 && j >= 0 && j < job.target.size()) begin
      if (job.mode != REF_MODE_GLOBAL) return 0;
      gap_cost = longint'(job.gap_open) + longint'(j + 1) * longint'(job.gap_extend);
      return ref_sat(-gap_cost);
    end
    if (j == -1 && i >= 0 && i < job.query.size()) begin
      if (job.mode == REF_MODE_LOCAL) return 0;
      gap_cost = longint'(job.gap_open) + longint'(i + 1) * longint'(job.gap_extend);
      return ref_sat(-gap_cost);
    end
    return REF_NEG_INF;
  endfunction

  function automatic int ref_boundary_h(input ref_job_t job, input int i, input int j);
    return ref_boundary_value(job, i, j);
  endfunction

  function automatic bit ref_row_has_cells(const ref ref_job_t job, input int i);
    int first_col;
    int last_col;
    first_col = ref_max(0, i + job.band_lo);
    last_col  = ref_min(job.target.size() - 1, i + job.band_lo + job.band_width - 1);
    return job.band_width > 0 && first_col <= last_col;
  endfunction

  function automatic longint ref_computed_cells(input ref_job_t job);
    /*verilator no_inline_task*/
    longint count;
    int first_col;
    int last_col;
    int offsets[$];
    int lo;
    if (ref_step(job) > 0) ref_pass_offsets(job, offsets);
    count = 0;
    for (int i = 0; i < job.query.size(); i++) begin
      lo = ref_row_lo(job, offsets, i);
      first_col = ref_max(0, i + lo);
      last_col = ref_min(job.target.size() - 1, i + lo + job.band_width - 1);
      if (first_col <= last_col) count += last_col - first_col + 1;
    end
    return count;
  endfunction

  // adaptive band

  function automatic void ref_set_band(inout ref_job_t job, input int band_shift,
                                       input int group_log2, input int pes_per_core);
    job.band_shift = band_shift;
    job.pass_rows  = pes_per_core << group_log2;
  endfunction

  function automatic int ref_step(const ref ref_job_t job);
    if (job.band_shift <= 0) return 0;
    if (job.pass_rows <= 0)
      $fatal(1, "msw_ref_pkg: band_shift %0d without pass_rows", job.band_shift);
    return ref_min(job.band_shift, job.band_width / 2);
  endfunction

  function automatic int ref_passes(const ref ref_job_t job);
    if (job.pass_rows <= 0) return 1;
    return (job.query.size() + job.pass_rows - 1) / job.pass_rows;
  endfunction

  // reach interval [lo_min, lo_max] of pass q in global and semi-global mode
  function automatic void ref_reach(const ref ref_job_t job, input int step, input int passes,
                                    input int pass, output int lo_min, output int lo_max);
    int rows;
    int cols;
    int slack;
    rows  = job.query.size();
    cols  = job.target.size();
    slack = step * (passes - 1 - pass);
    if (job.mode == REF_MODE_GLOBAL) lo_min = cols - rows - job.band_width + 1 - slack;
    else lo_min = 2 - rows - job.band_width - slack;
    lo_max = cols - rows + slack;
  endfunction

  function automatic int ref_row_lo(const ref ref_job_t job, const ref int offsets[$], input int i);
    if (ref_step(job) == 0 || i < 0 || i >= job.query.size()) return job.band_lo;
    return offsets[i/job.pass_rows];
  endfunction

  function automatic bit ref_in_band(const ref ref_job_t job, const ref int offsets[$], input int i,
                                     input int j);
    return ref_computed_at(job, ref_row_lo(job, offsets, i), i, j);
  endfunction

  function automatic void ref_band_start(const ref ref_job_t job, output ref_band_t band);
    band.step   = ref_step(job);
    band.passes = ref_passes(job);
    band.pass_lo.delete();
    for (int p = 0; p < band.passes; p++) band.pass_lo.push_back(job.band_lo);
  endfunction

  function automatic int ref_band_lo(const ref ref_job_t job, const ref ref_band_t band,
                                     input int i);
    if (band.step == 0 || i < 0) return job.band_lo;
    return band.pass_lo[i/job.pass_rows];
  endfunction

  // offset of pass p + 2 once row i, the last row of pass p, is known
  function automatic void ref_band_decide(const ref ref_job_t job, inout ref_band_t band,
                                          input int i, const ref ref_row_t row);
    int pass;
    int best_score;
    int best_col;
    int lo_next;
    int move;
    int lo_min;
    int lo_max;
    int half;
    bit found;
    bit hold;

    if (band.step == 0 || (i + 1) % job.pass_rows != 0) return;
    pass = i / job.pass_rows;
    if (pass > band.passes - 3) return;
    lo_next = band.pass_lo[pass+1];
    half = job.band_width / 2;

    found = 0;
    best_score = REF_NEG_INF;
    best_col = 0;
    for (int m = 0; m < job.band_width; m++) begin
      if (!row.computed[m]) continue;
      if (!found || row.h[m] > best_score) begin
        found = 1;
        best_score = row.h[m];
        best_col = i + band.pass_lo[pass] + m;
      end
    end
    hold = !found || best_score == REF_NEG_INF || (job.mode == REF_MODE_LOCAL && best_score == 0);

    move = hold ? 0 : best_col - i - half - lo_next;
    move = ref_max(-band.step, ref_min(band.step, move));
    lo_next += move;
    if (job.mode != REF_MODE_LOCAL) begin
      ref_reach(job, band.step, band.passes, pass + 2, lo_min, lo_max);
      lo_next = ref_max(lo_min, ref_min(lo_max, lo_next));
    end
    band.pass_lo[pass+2] = lo_next;
  endfunction

  // descriptor checks

  function automatic bit ref_job_invalid(input ref_job_t job, input int group_log2);
    int rows;
    int cols;
    int first_row;
    int last_row;
    rows = job.query.size();
    cols = job.target.size();
    if (job.mode < 0 || job.mode > 2) return 1;
    if (rows < 1 || rows > 16384) return 1;
    if (cols < 1 || cols > 32768) return 1;
    if (job.band_width < 1 || job.band_width > 2048) return 1;
    if (group_log2 < 0 || group_log2 > 4) return 1;
    if (job.band_shift < 0 || job.band_shift > REF_MAX_BAND_SHIFT) return 1;
    if (ref_step(job) == 0) begin
      if (job.mode == REF_MODE_GLOBAL && !ref_computed(job, rows - 1, cols - 1)) return 1;
      if (job.mode == REF_MODE_SEMI && !ref_row_has_cells(job, rows - 1)) return 1;
    end else if (job.mode != REF_MODE_LOCAL) begin
      int lo_min;
      int lo_max;
      ref_reach(job, ref_step(job), ref_passes(job), ref_min(1, ref_passes(job) - 1), lo_min,
                lo_max);
      if (job.band_lo < lo_min || job.band_lo > lo_max) return 1;
    end
    first_row = ref_max(0, 1 - job.band_lo - job.band_width);
    last_row  = ref_min(rows - 1, cols - 1 - job.band_lo);
    if (job.mode == REF_MODE_LOCAL && first_row > last_row) return 1;
    return 0;
  endfunction

  function automatic bit ref_group_fits(input int num_cores, input int group_log2);
    return (1 << group_log2) <= num_cores;
  endfunction

  function automatic bit ref_valid(input ref_job_t job, input int num_cores, input int group_log2);
    return !ref_job_invalid(job, group_log2) && ref_group_fits(num_cores, group_log2);
  endfunction

  // one computed cell

  function automatic void ref_cell(const ref ref_job_t job, input int i, input int j,
                                   input int h_left, input int e_left, input int h_up,
                                   input int f_up, input int h_diag, output int h, output int e,
                                   output int f, output byte unsigned ptr);
    int open_extend;
    int e_open;
    int e_ext_value;
    int f_open;
    int f_ext_value;
    int d;
    bit e_ext;
    bit f_ext;
    int source;

    open_extend = job.gap_open + job.gap_extend;
    e_open = ref_sub(h_left, open_extend);
    e_ext_value = ref_sub(e_left, job.gap_extend);
    e_ext = e_ext_value > e_open;
    e = e_ext ? e_ext_value : e_open;

    f_open = ref_sub(h_up, open_extend);
    f_ext_value = ref_sub(f_up, job.gap_extend);
    f_ext = f_ext_value > f_open;
    f = f_ext ? f_ext_value : f_open;

    d = ref_add(h_diag, ref_subst(job, i, j));
    h = ref_max(d, ref_max(e, f));
    if (job.mode == REF_MODE_LOCAL) h = ref_max(h, 0);

    if (job.mode == REF_MODE_LOCAL && h == 0) source = REF_SRC_ZERO;
    else if (d == h) source = REF_SRC_DIAG;
    else if (e == h) source = REF_SRC_E;
    else source = REF_SRC_F;
    ptr = byte'(source | (int'(e_ext) << 2) | (int'(f_ext) << 3));
  endfunction

  // row i from row i-1, both indexed by band step
  function automatic void ref_row(const ref ref_job_t job, input int i, const ref ref_row_t above,
                                  output ref_row_t row);
    ref_band_row(job, i, job.band_lo, job.band_lo, above, row);
  endfunction

  // Row i at offset lo from row i-1 at offset lo_above. The diagonal source of column 0 is the
  // column -1 boundary even where a left shift puts it below the band above.
  function automatic void ref_band_row(const ref ref_job_t job, input int i, input int lo,
                                       input int lo_above, const ref ref_row_t above,
                                       output ref_row_t row);
    int width;
    int shift;
    int j;
    int h_left;
    int e_left;
    int h_up;
    int f_up;
    int h_diag;

    width = job.band_width;
    row.h = new[width];
    row.e = new[width];
    row.f = new[width];
    row.ptr = new[width];
    row.computed = new[width];
    shift = lo - lo_above;

    for (int m = 0; m < width; m++) begin
      j = i + lo + m;
      row.h[m] = REF_NEG_INF;
      row.e[m] = REF_NEG_INF;
      row.f[m] = REF_NEG_INF;
      row.ptr[m] = 0;
      row.computed[m] = 0;
      if (j < 0 || j >= job.target.size()) continue;

      if (j == 0) begin
        h_left = ref_boundary_value(job, i, -1);
        e_left = REF_NEG_INF;
      end else if (m == 0) begin
        h_left = REF_NEG_INF;
        e_left = REF_NEG_INF;
      end else begin
        h_left = row.h[m-1];
        e_left = row.e[m-1];
      end

      if (i == 0) begin
        h_up = ref_boundary_value(job, -1, j);
        f_up = REF_NEG_INF;
      end else if (m + 1 + shift < 0 || m + 1 + shift >= width) begin
        h_up = REF_NEG_INF;
        f_up = REF_NEG_INF;
      end else begin
        h_up = above.h[m+1+shift];
        f_up = above.f[m+1+shift];
      end

      if (i == 0 || j == 0) h_diag = ref_boundary_value(job, i - 1, j - 1);
      else if (m + shift < 0 || m + shift >= width) h_diag = REF_NEG_INF;
      else h_diag = above.h[m+shift];

      ref_cell(job, i, j, h_left, e_left, h_up, f_up, h_diag, row.h[m], row.e[m], row.f[m],
               row.ptr[m]);
      row.computed[m] = 1;
    end
  endfunction

  // best cell with the mode's tie-break, cells offered in row-major order
  function automatic void ref_best_offer(const ref ref_job_t job, input int i, input int j,
                                         input int h, inout ref_best_t best);
    if (job.mode == REF_MODE_GLOBAL) begin
      if (i != job.query.size() - 1 || j != job.target.size() - 1) return;
    end else if (job.mode == REF_MODE_SEMI) begin
      if (i != job.query.size() - 1) return;
    end
    if (!best.found || h > best.score) begin
      best.found = 1;
      best.score = h;
      best.row   = i;
      best.col   = j;
    end
  endfunction

  function automatic void ref_result_from_best(const ref ref_job_t job, input ref_best_t best,
                                               output ref_result_t res);
    res.cigar.delete();
    res.query_start = 0;
    res.target_start = 0;
    res.end_row = best.found ? best.row : -1;
    res.end_col = best.found ? best.col : -1;
    if (!best.found || (job.mode == REF_MODE_LOCAL && best.score == 0)) begin
      res.empty = 1;
      res.score = 0;
      res.query_end = 0;
      res.target_end = 0;
    end else begin
      res.empty = 0;
      res.score = best.score;
      res.query_end = best.row + 1;
      res.target_end = best.col + 1;
    end
  endfunction

  // a global or semi-global adaptive band that left the window can end on a NEG_INF cell
  function automatic bit ref_unreached(const ref ref_job_t job, const ref ref_result_t res);
    return job.mode != REF_MODE_LOCAL && !res.empty && res.score == REF_NEG_INF;
  endfunction

  function automatic void ref_fill(input ref_job_t job, output ref_dp_t dp);
    /*verilator no_inline_task*/
    ref_row_t above;
    ref_row_t row;
    ref_band_t band;
    int width;
    int base;

    ref_band_start(job, band);
    width = job.band_width;
    dp.rows = job.query.size();
    dp.width = width;
    dp.h = new[dp.rows * width];
    dp.e = new[dp.rows * width];
    dp.f = new[dp.rows * width];
    dp.ptr = new[dp.rows * width];
    dp.computed = new[dp.rows * width];
    dp.lo = new[dp.rows];

    for (int i = 0; i < dp.rows; i++) begin
      dp.lo[i] = ref_band_lo(job, band, i);
      ref_band_row(job, i, dp.lo[i], ref_band_lo(job, band, i - 1), above, row);
      ref_band_decide(job, band, i, row);
      base = i * width;
      for (int m = 0; m < width; m++) begin
        dp.h[base+m] = row.h[m];
        dp.e[base+m] = row.e[m];
        dp.f[base+m] = row.f[m];
        dp.ptr[base+m] = row.ptr[m];
        dp.computed[base+m] = row.computed[m];
      end
      above = row;
    end
    dp.pass_lo = band.pass_lo;
  endfunction

  // a matrix built without row offsets is read at the descriptor's offset
  function automatic int ref_dp_lo(const ref ref_job_t job, const ref ref_dp_t dp, input int i);
    return (i >= 0 && i < dp.lo.size()) ? dp.lo[i] : job.band_lo;
  endfunction

  function automatic void ref_best(input ref_job_t job, input ref_dp_t dp, output ref_result_t res);
    /*verilator no_inline_task*/
    ref_best_t best;
    int index;
    best.found = 0;
    best.score = 0;
    best.row   = -1;
    best.col   = -1;
    for (int i = 0; i < dp.rows; i++) begin
      for (int m = 0; m < dp.width; m++) begin
        index = i * dp.width + m;
        if (dp.computed[index])
          ref_best_offer(job, i, i + ref_dp_lo(job, dp, i) + m, dp.h[index], best);
      end
    end
    ref_result_from_best(job, best, res);
  endfunction

  // score and end cell without the matrix, for long score-only jobs
  function automatic void ref_score(input ref_job_t job, output ref_result_t res);
    /*verilator no_inline_task*/
    int offsets[$];
    if (job.zdrop > 0) begin
      ref_zdrop_score(job, res);
      return;
    end
    ref_score_band(job, res, offsets);
  endfunction

  function automatic void ref_score_band(input ref_job_t job, output ref_result_t res,
                                         output int offsets[$]);
    /*verilator no_inline_task*/
    ref_row_t above;
    ref_row_t row;
    ref_best_t best;
    ref_band_t band;
    int lo;
    ref_band_start(job, band);
    best.found = 0;
    best.score = 0;
    best.row   = -1;
    best.col   = -1;
    for (int i = 0; i < job.query.size(); i++) begin
      lo = ref_band_lo(job, band, i);
      ref_band_row(job, i, lo, ref_band_lo(job, band, i - 1), above, row);
      ref_band_decide(job, band, i, row);
      for (int m = 0; m < job.band_width; m++) begin
        if (row.computed[m]) ref_best_offer(job, i, i + lo + m, row.h[m], best);
      end
      above = row;
    end
    ref_result_from_best(job, best, res);
    offsets = band.pass_lo;
  endfunction

  // offset of every pass, lo_0 to lo_(P-1)
  function automatic void ref_pass_offsets(input ref_job_t job, output int offsets[$]);
    /*verilator no_inline_task*/
    ref_result_t res;
    ref_score_band(job, res, offsets);
  endfunction

  // wavefront schedule

  // Steps from each PE's first cell of the job to its last, summed over the group's PEs, with
  // band step m of pass p at step p * period + 2r + m on PE r. The offsets are those of
  // ref_pass_offsets and go unused for a static job.
  function automatic longint ref_active_steps(const ref ref_job_t job, input int period,
                                              const ref int offsets[$]);
    /*verilator no_inline_task*/
    longint first[];
    longint last[];
    longint start;
    longint total;
    int lo;
    int m_first;
    int m_last;
    int row;

    if (job.pass_rows <= 0) $fatal(1, "msw_ref_pkg: ref_active_steps without pass_rows");
    if (ref_step(job) > 0 && offsets.size() != ref_passes(job))
      $fatal(1, "msw_ref_pkg: %0d offsets for %0d passes", offsets.size(), ref_passes(job));
    first = new[job.pass_rows];
    last  = new[job.pass_rows];
    foreach (first[r]) first[r] = -1;

    for (int i = 0; i < job.query.size(); i++) begin
      lo = ref_row_lo(job, offsets, i);
      m_first = ref_max(0, -(i + lo));
      m_last = ref_min(job.band_width - 1, job.target.size() - 1 - i - lo);
      if (m_first > m_last) continue;
      row = i % job.pass_rows;
      start = longint'(i / job.pass_rows) * period + 2 * row;
      if (first[row] < 0) first[row] = start + m_first;
      last[row] = start + m_last;
    end

    total = 0;
    foreach (first[r]) if (first[r] >= 0) total += last[r] - first[r] + 1;
    return total;
  endfunction

  function automatic byte unsigned ref_ptr_at(const ref ref_job_t job, const ref ref_dp_t dp,
                                              input int i, input int j);
    int m;
    int lo;
    lo = ref_dp_lo(job, dp, i);
    m  = j - i - lo;
    if (!ref_computed_at(job, lo, i, j)) begin
      $error("msw_ref_pkg: walk reached masked cell (%0d,%0d)", i, j);
      return 0;
    end
    return dp.ptr[i*dp.width+m];
  endfunction

  function automatic int unsigned ref_cigar_word(input int length, input int op);
    return (int'(length) << 4) | op;
  endfunction

  // runs are collected end first and reversed at the end
  function automatic void ref_push_op(inout int unsigned runs[$], input int op);
    int unsigned last;
    if (runs.size() > 0) begin
      last = runs[$];
      if ((last & 32'hF) == op) begin
        runs[$] = last + 32'h10;
        return;
      end
    end
    runs.push_back(ref_cigar_word(1, op));
  endfunction

  function automatic void ref_push_run(inout int unsigned runs[$], input int length, input int op);
    for (int k = 0; k < length; k++) ref_push_op(runs, op);
  endfunction

  function automatic void ref_walk(input ref_job_t job, input ref_dp_t dp, inout ref_result_t res);
    ref_walk_state_e state;
    int unsigned runs[$];
    byte unsigned ptr;
    int i;
    int j;
    int query_start;
    int target_start;
    int rows;

    res.cigar.delete();
    if (res.empty || ref_unreached(job, res)) return;
    rows = job.query.size();
    i = res.end_row;
    j = res.end_col;
    state = WALK_H;

    forever begin
      if (state == WALK_H && (i < 0 || j < 0)) begin
        query_start  = i + 1;
        target_start = j + 1;
        if (i >= 0 && job.mode != REF_MODE_LOCAL) begin
          ref_push_run(runs, i + 1, REF_OP_I);
          query_start = 0;
        end
        if (j >= 0 && job.mode == REF_MODE_GLOBAL) begin
          ref_push_run(runs, j + 1, REF_OP_D);
          target_start = 0;
        end
        break;
      end

      ptr = ref_ptr_at(job, dp, i, j);
      if (state == WALK_H) begin
        case (int'(ptr & 3))
          REF_SRC_ZERO: begin
            query_start  = i + 1;
            target_start = j + 1;
            break;
          end
          REF_SRC_DIAG: begin
            ref_push_op(runs, REF_OP_M);
            i--;
            j--;
          end
          REF_SRC_E: state = WALK_E;
          default:   state = WALK_F;
        endcase
      end else if (state == WALK_E) begin
        ref_push_op(runs, REF_OP_D);
        state = ptr[2] ? WALK_E : WALK_H;
        j--;
      end else begin
        ref_push_op(runs, REF_OP_I);
        state = ptr[3] ? WALK_F : WALK_H;
        i--;
      end
    end

    res.query_start  = query_start;
    res.target_start = target_start;
    if (job.mode == REF_MODE_LOCAL && query_start > 0)
      res.cigar.push_back(ref_cigar_word(query_start, REF_OP_S));
    for (int k = runs.size() - 1; k >= 0; k--) res.cigar.push_back(runs[k]);
    if (job.mode == REF_MODE_LOCAL && rows - res.query_end > 0)
      res.cigar.push_back(ref_cigar_word(rows - res.query_end, REF_OP_S));
  endfunction

  function automatic void ref_align(input ref_job_t job, output ref_result_t res);
    /*verilator no_inline_task*/
    ref_dp_t dp;
    if (job.zdrop > 0) begin
      ref_zdrop_align(job, res);
      return;
    end
    ref_fill(job, dp);
    ref_best(job, dp, res);
    ref_walk(job, dp, res);
  endfunction

  // rescoring

  function automatic bit ref_rescore(input ref_job_t job, input ref_result_t res,
                                     output string why);
    int rows;
    int cols;
    int i;
    int j;
    int h;
    int op;
    int length;
    int previous_op;
    int first;
    int last;
    int open_extend;
    int offsets[$];

    why = "";
    if (ref_step(job) > 0) ref_pass_offsets(job, offsets);
    rows = job.query.size();
    cols = job.target.size();
    open_extend = job.gap_open + job.gap_extend;

    if (res.empty) begin
      if (res.score != 0 || res.cigar.size() != 0 || res.query_start != 0 ||
          res.query_end != 0 || res.target_start != 0 || res.target_end != 0) begin
        why = "empty result with a score, coordinates or operations";
        return 0;
      end
      return 1;
    end

    if (res.cigar.size() == 0) begin
      why = "no operations";
      return 0;
    end
    if (res.query_start < 0 || res.query_start >= res.query_end || res.query_end > rows ||
        res.target_start < 0 || res.target_end > cols || res.target_start > res.target_end) begin
      why = $sformatf(
          "coordinates out of range q %0d..%0d t %0d..%0d",
          res.query_start,
          res.query_end,
          res.target_start,
          res.target_end
      );
      return 0;
    end
    if (job.mode != REF_MODE_LOCAL && (res.query_start != 0 ||
                                       (!res.dropped && res.query_end != rows))) begin
      why = "query not aligned end to end";
      return 0;
    end
    if (job.mode == REF_MODE_GLOBAL && (res.target_start != 0 ||
                                        (!res.dropped && res.target_end != cols))) begin
      why = "target not aligned end to end";
      return 0;
    end

    // soft clips
    first = 0;
    last  = res.cigar.size() - 1;
    if ((res.cigar[first] & 32'hF) == REF_OP_S) begin
      if (job.mode != REF_MODE_LOCAL || (res.cigar[first] >> 4) != res.query_start) begin
        why = "leading soft clip does not match the query start";
        return 0;
      end
      first++;
    end else if (job.mode == REF_MODE_LOCAL && res.query_start != 0) begin
      why = "missing leading soft clip";
      return 0;
    end
    if (last >= first && (res.cigar[last] & 32'hF) == REF_OP_S) begin
      if ((job.mode != REF_MODE_LOCAL && !res.dropped) ||
          (res.cigar[last] >> 4) != rows - res.query_end) begin
        why = "trailing soft clip does not match the query end";
        return 0;
      end
      last--;
    end else if ((job.mode == REF_MODE_LOCAL || res.dropped) && res.query_end != rows) begin
      why = "missing trailing soft clip";
      return 0;
    end
    if (last < first) begin
      why = "only soft clips";
      return 0;
    end

    // path from the cell before the start
    i = res.query_start - 1;
    j = res.target_start - 1;
    h = 0;
    previous_op = -1;
    for (int k = first; k <= last; k++) begin
      op = res.cigar[k] & 4'hF;
      length = res.cigar[k] >> 4;
      if (length == 0) begin
        why = $sformatf("word %0d has length 0", k);
        return 0;
      end
      if (op == previous_op) begin
        why = $sformatf("word %0d repeats the previous operation", k);
        return 0;
      end
      previous_op = op;
      for (int step = 0; step < length; step++) begin
        case (op)
          REF_OP_M: begin
            i++;
            j++;
            if (!ref_in_band(job, offsets, i, j)) begin
              why = $sformatf("match at (%0d,%0d) outside the band or window", i, j);
              return 0;
            end
            h = ref_add(h, ref_subst(job, i, j));
          end
          REF_OP_I: begin
            i++;
            if (!ref_in_band(job, offsets, i, j) && !(j == -1 && i < rows)) begin
              why = $sformatf("insertion at (%0d,%0d) outside the band or window", i, j);
              return 0;
            end
            h = ref_sub(h, (step == 0) ? open_extend : job.gap_extend);
          end
          REF_OP_D: begin
            j++;
            if (!ref_in_band(job, offsets, i, j) && !(i == -1 && j < cols)) begin
              why = $sformatf("deletion at (%0d,%0d) outside the band or window", i, j);
              return 0;
            end
            h = ref_sub(h, (step == 0) ? open_extend : job.gap_extend);
          end
          default: begin
            why = $sformatf("word %0d has operation %0d", k, op);
            return 0;
          end
        endcase
      end
    end

    if (i != res.query_end - 1 || j != res.target_end - 1) begin
      why = $sformatf(
          "path ends at (%0d,%0d), result says (%0d,%0d)",
          i,
          j,
          res.query_end - 1,
          res.target_end - 1
      );
      return 0;
    end
    if (h != res.score) begin
      why = $sformatf("rescored %0d, result says %0d", h, res.score);
      return 0;
    end
    return 1;
  endfunction

  // random pairs

  function automatic void ref_random_pair(
      input int query_len, input int target_len, input int sub_permille, input int indel_permille,
      output byte unsigned query[$], output byte unsigned target[$]);
    int position;
    int draw;
    byte unsigned base;

    query.delete();
    target.delete();
    for (int k = 0; k < target_len; k++) target.push_back(byte'($urandom_range(0, 3)));

    position = 0;
    while (query.size() < query_len) begin
      draw = $urandom_range(0, 999);
      if (draw < indel_permille / 2) begin
        query.push_back(byte'($urandom_range(0, 3)));
      end else if (draw < indel_permille) begin
        position++;
      end else begin
        base = (position < target_len) ? target[position] : byte'($urandom_range(0, 3));
        if ($urandom_range(0, 999) < sub_permille) base = byte'((base + $urandom_range(1, 3)) % 4);
        query.push_back(base);
        position++;
      end
    end
  endfunction

  // Query read off the target with a net drift of the path. A positive drift skips a target base
  // with that chance per query base and moves the path right, a negative one inserts a query
  // base and moves it left.
  function automatic void ref_drifting_pair(
      input int query_len, input int target_len, input int sub_permille, input int drift_permille,
      output byte unsigned query[$], output byte unsigned target[$]);
    int position;
    byte unsigned base;

    query.delete();
    target.delete();
    for (int k = 0; k < target_len; k++) target.push_back(byte'($urandom_range(0, 3)));

    position = 0;
    while (query.size() < query_len) begin
      if ($urandom_range(0, 999) < (drift_permille < 0 ? -drift_permille : drift_permille)) begin
        if (drift_permille > 0) position++;
        else query.push_back(byte'($urandom_range(0, 3)));
        continue;
      end
      base = (position < target_len) ? target[position] : byte'($urandom_range(0, 3));
      if ($urandom_range(0, 999) < sub_permille) base = byte'((base + $urandom_range(1, 3)) % 4);
      query.push_back(base);
      position++;
    end
  endfunction

  // a simulated pair as the compression measurements take it: match 2, mismatch -4, N -1, gap
  // open 4 and extend 2, 5% substitutions and 1% indels, a target flank outside global mode,
  // and a band of the given width centred on the diagonal
  function automatic void ref_simulated_job(input int mode, input int query_len, input int flank,
                                            input int width, output ref_job_t job);
    byte unsigned query[$];
    byte unsigned target[$];
    job.mode = mode;
    job.gap_open = 4;
    job.gap_extend = 2;
    for (int q = 0; q < 5; q++)
      for (int t = 0; t < 5; t++) job.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : (q == t) ? 2 : -4;
    ref_random_pair(query_len, query_len + ((mode == REF_MODE_GLOBAL) ? 0 : flank), 50, 10, query,
                    target);
    job.query = query;
    job.target = target;
    job.band_width = width;
    job.band_lo = (mode == REF_MODE_GLOBAL) ? int'(target.size()) - int'(query.size()) - width / 2 :
        -(width / 2);
  endfunction

  // formatting

  function automatic string ref_cigar_string(input int unsigned cigar[$]);
    string text;
    string letter;
    text = "";
    foreach (cigar[k]) begin
      case (cigar[k] & 32'hF)
        REF_OP_M: letter = "M";
        REF_OP_I: letter = "I";
        REF_OP_D: letter = "D";
        REF_OP_S: letter = "S";
        default:  letter = "?";
      endcase
      text = {text, $sformatf("%0d%s", cigar[k] >> 4, letter)};
    end
    return text;
  endfunction

  function automatic string ref_result_string(input ref_result_t res);
    return $sformatf(
        "score %0d q %0d..%0d t %0d..%0d end (%0d,%0d)%s %s",
        res.score,
        res.query_start,
        res.query_end,
        res.target_start,
        res.target_end,
        res.end_row,
        res.end_col,
        res.empty ? " empty" : "",
        ref_cigar_string(
            res.cigar
        )
    );
  endfunction

  // z-drop

  typedef struct {
    ref_best_t best;
    bit dropped;
    int drop_row;
  } ref_zdrop_t;

  function automatic void ref_zdrop_start(output ref_zdrop_t z);
    z.best.found = 0;
    z.best.score = 0;
    z.best.row = -1;
    z.best.col = -1;
    z.dropped = 0;
    z.drop_row = 0;
  endfunction

  // Best of row i, ties to the smallest column. A row without a computed cell or whose best is
  // NEG_INF returns 0 and is skipped.
  function automatic bit ref_zdrop_row_best(input int i, input int lo, const ref ref_row_t row,
                                            output int score, output int col);
    bit found;
    found = 0;
    score = REF_NEG_INF;
    col   = -1;
    for (int m = 0; m < row.h.size(); m++) begin
      if (!row.computed[m]) continue;
      if (!found || row.h[m] > score) begin
        found = 1;
        score = row.h[m];
        col   = i + lo + m;
      end
    end
    return found && score != REF_NEG_INF;
  endfunction

  // exact, so that no term saturates
  function automatic bit ref_zdrop_test(input int zdrop, input int gap_extend,
                                        input ref_best_t best, input int score, input int row,
                                        input int col);
    longint distance;
    distance = longint'(col - row) - longint'(best.col - best.row);
    if (distance < 0) distance = -distance;
    return longint'(best.score) - longint'(score) - longint'(gap_extend) * distance >
        longint'(zdrop);
  endfunction

  // rows are offered in row order, and none after the drop row counts
  function automatic void ref_zdrop_offer(const ref ref_job_t job, input int i, input int lo,
                                          const ref ref_row_t row, inout ref_zdrop_t z);
    int score;
    int col;
    if (z.dropped || !ref_zdrop_row_best(i, lo, row, score, col)) return;
    if (!z.best.found || score > z.best.score) begin
      z.best.found = 1;
      z.best.score = score;
      z.best.row   = i;
      z.best.col   = col;
    end else if (ref_zdrop_test(job.zdrop, job.gap_extend, z.best, score, i, col)) begin
      z.dropped  = 1;
      z.drop_row = i;
    end
  endfunction

  function automatic void ref_zdrop_dp_row(const ref ref_dp_t dp, input int i,
                                           output ref_row_t row);
    row.h = new[dp.width];
    row.e = new[dp.width];
    row.f = new[dp.width];
    row.ptr = new[dp.width];
    row.computed = new[dp.width];
    for (int m = 0; m < dp.width; m++) begin
      row.h[m] = dp.h[i*dp.width+m];
      row.e[m] = dp.e[i*dp.width+m];
      row.f[m] = dp.f[i*dp.width+m];
      row.ptr[m] = dp.ptr[i*dp.width+m];
      row.computed[m] = dp.computed[i*dp.width+m];
    end
  endfunction

  function automatic void ref_zdrop_rows(input ref_job_t job, input ref_dp_t dp,
                                         output ref_zdrop_t z);
    /*verilator no_inline_task*/
    ref_row_t row;
    ref_zdrop_start(z);
    for (int i = 0; i < dp.rows && !z.dropped; i++) begin
      ref_zdrop_dp_row(dp, i, row);
      ref_zdrop_offer(job, i, ref_dp_lo(job, dp, i), row, z);
    end
  endfunction

  // a job that never drops keeps the result of Z = 0
  function automatic void ref_zdrop_end(const ref ref_job_t job, input ref_zdrop_t z,
                                        inout ref_result_t res);
    if (z.dropped) ref_result_from_best(job, z.best, res);
    res.dropped  = z.dropped;
    res.drop_row = z.dropped ? z.drop_row : 0;
  endfunction

  // trailing soft clip of a dropped global or semi-global job, after the walk
  function automatic void ref_zdrop_clip(const ref ref_job_t job, inout ref_result_t res);
    int rows;
    rows = job.query.size();
    if (!res.dropped || res.empty || job.mode == REF_MODE_LOCAL) return;
    if (rows - res.query_end > 0)
      res.cigar.push_back(ref_cigar_word(rows - res.query_end, REF_OP_S));
  endfunction

  function automatic void ref_zdrop_align(input ref_job_t job, output ref_result_t res);
    ref_dp_t dp;
    ref_zdrop_t z;
    ref_fill(job, dp);
    ref_best(job, dp, res);
    ref_zdrop_rows(job, dp, z);
    ref_zdrop_end(job, z, res);
    ref_walk(job, dp, res);
    ref_zdrop_clip(job, res);
  endfunction

  function automatic void ref_zdrop_score(input ref_job_t job, output ref_result_t res);
    ref_row_t above;
    ref_row_t row;
    ref_best_t best;
    ref_band_t band;
    ref_zdrop_t z;
    int lo;
    ref_band_start(job, band);
    ref_zdrop_start(z);
    best.found = 0;
    best.score = 0;
    best.row   = -1;
    best.col   = -1;
    for (int i = 0; i < job.query.size(); i++) begin
      lo = ref_band_lo(job, band, i);
      ref_band_row(job, i, lo, ref_band_lo(job, band, i - 1), above, row);
      ref_band_decide(job, band, i, row);
      ref_zdrop_offer(job, i, lo, row, z);
      if (z.dropped) break;
      for (int m = 0; m < job.band_width; m++) begin
        if (row.computed[m]) ref_best_offer(job, i, i + lo + m, row.h[m], best);
      end
      above = row;
    end
    ref_result_from_best(job, best, res);
    ref_zdrop_end(job, z, res);
  endfunction

  // passes run: all P, or up to min(p_Z + 1, P - 1) after a drop in pass p_Z
  function automatic int ref_zdrop_passes(const ref ref_job_t job, const ref ref_result_t res);
    int passes;
    if (job.pass_rows <= 0) $fatal(1, "msw_ref_pkg: z-drop passes without pass_rows");
    passes = ref_passes(job);
    if (!res.dropped) return passes;
    return ref_min(res.drop_row / job.pass_rows + 1, passes - 1) + 1;
  endfunction

  // computed cells of the passes run, as PERF_CELLS counts them
  function automatic longint ref_zdrop_cells(input ref_job_t job, input ref_result_t res);
    /*verilator no_inline_task*/
    longint count;
    int offsets[$];
    int rows;
    int lo;
    int first_col;
    int last_col;
    if (ref_step(job) > 0) ref_pass_offsets(job, offsets);
    rows  = ref_min(job.query.size(), ref_zdrop_passes(job, res) * job.pass_rows);
    count = 0;
    for (int i = 0; i < rows; i++) begin
      lo = ref_row_lo(job, offsets, i);
      first_col = ref_max(0, i + lo);
      last_col = ref_min(job.target.size() - 1, i + lo + job.band_width - 1);
      if (first_col <= last_col) count += last_col - first_col + 1;
    end
    return count;
  endfunction

  // TB_OVERFLOW of a traceback job from the smallest row with a computed cell in a lost block,
  // -1 when every block was stored
  function automatic bit ref_zdrop_tb_overflow(const ref ref_job_t job, const ref ref_result_t res,
                                               input int lost_row);
    if (lost_row < 0 || res.empty || ref_unreached(job, res)) return 0;
    if (res.dropped) return lost_row <= res.end_row;
    return 1;
  endfunction

endpackage
