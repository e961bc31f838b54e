// z-drop jobs

localparam longint ZDROP_UNTESTED = -64'sd1099511627776;
localparam int ZDROP_MAX = 65535;

// +zdrop_off runs every job at Z = 0, to check the cases on a design without z-drop
bit zdrop_off = 0;

// +traffic draws memory latency and stalls, which leave PERF_ACTIVE above the schedule
bit zdrop_traffic = 0;

// one row as the drop rule takes it
typedef struct {
  bit cells;
  bit taken;
  int score;
  int col;
} zdrop_row_t;

// the left side of the drop test for each row that keeps B, in a run that never drops
typedef struct {
  longint measure[$];
  longint distance[$];
  int best_row[$];
  int best_score[$];
} zdrop_trace_t;

// a job and its twin, whose completions must agree
typedef struct {
  int unsigned tag;
  int unsigned twin;
  string what;
} zdrop_twin_t;

zdrop_twin_t zdrop_twins[$];

task automatic zdrop_start(input int dq_size_log2, input int cq_size_log2);
  zdrop_off = $test$plusargs("zdrop_off");
  zdrop_traffic = $test$plusargs("traffic");
  keep_completions = 1;
  start(dq_size_log2, cq_size_log2);
  if (zdrop_traffic) begin
    set_random_traffic(80, 150);
    u_host.stall_permille = 300;
  end
endtask

function automatic void zdrop_row_bests(input ref_job_t job, output zdrop_row_t rows[$]);
  ref_dp_t dp;
  ref_row_t row;
  zdrop_row_t best;
  ref_fill(job, dp);
  rows.delete();
  for (int i = 0; i < dp.rows; i++) begin
    ref_zdrop_dp_row(dp, i, row);
    best.cells = 0;
    foreach (row.computed[m]) if (row.computed[m]) best.cells = 1;
    best.taken = ref_zdrop_row_best(i, ref_dp_lo(job, dp, i), row, best.score, best.col);
    rows.push_back(best);
  end
endfunction

function automatic void zdrop_trace(input ref_job_t job, input zdrop_row_t rows[$],
                                    output zdrop_trace_t trace);
  ref_best_t best;
  longint distance;
  best.found = 0;
  best.score = 0;
  best.row   = -1;
  best.col   = -1;
  trace.measure.delete();
  trace.distance.delete();
  trace.best_row.delete();
  trace.best_score.delete();
  foreach (rows[i]) begin
    trace.measure.push_back(ZDROP_UNTESTED);
    trace.distance.push_back(0);
    if (rows[i].taken) begin
      if (!best.found || rows[i].score > best.score) begin
        best.found = 1;
        best.score = rows[i].score;
        best.row   = i;
        best.col   = rows[i].col;
      end else begin
        distance = longint'(rows[i].col - i) - longint'(best.col - best.row);
        if (distance < 0) distance = -distance;
        trace.distance[i] = distance;
        trace.measure[i] = longint'(best.score) - longint'(rows[i].score) -
longint'(job.gap_extend) * distance;
      end
    end
    trace.best_row.push_back(best.row);
    trace.best_score.push_back(best.score);
  end
endfunction

function automatic void zdrop_trace_of(input ref_job_t job, output zdrop_row_t rows[$],
                                       output zdrop_trace_t trace);
  zdrop_row_bests(job, rows);
  zdrop_trace(job, rows, trace);
endfunction

// thresholds that make `row` the drop row: at least every earlier left side, below its own
function automatic bit zdrop_window(input zdrop_trace_t trace, input int row, output int z_min,
                                    output int z_max);
  longint low;
  low = 1;
  if (row < 0 || row >= trace.measure.size() || trace.measure[row] == ZDROP_UNTESTED) return 0;
  for (int i = 0; i < row; i++) if (trace.measure[i] > low) low = trace.measure[i];
  if (trace.measure[row] - 1 < low || low > ZDROP_MAX) return 0;
  z_min = int'(low);
  z_max = int'((trace.measure[row] - 1 > ZDROP_MAX) ? ZDROP_MAX : trace.measure[row] - 1);
  return 1;
endfunction

// the smallest threshold that never drops the job, 0 when the field cannot hold it
function automatic int zdrop_floor(input zdrop_trace_t trace);
  longint peak;
  peak = 1;
  foreach (trace.measure[i]) if (trace.measure[i] > peak) peak = trace.measure[i];
  return (peak > ZDROP_MAX) ? 0 : int'(peak);
endfunction

// query and target agree on their first `prefix` bases and are unrelated after them
function automatic void prefix_pair(input int rows, input int cols, input int prefix,
                                    output byte unsigned query[$],
                                    output byte unsigned target[$]);
  byte unsigned tail[$];
  random_bases(prefix, query);
  target = query;
  random_bases(rows - prefix, tail);
  query = {query, tail};
  random_bases(cols - prefix, tail);
  target = {target, tail};
endfunction

// a copy on the same sequences with its own tag, CIGAR buffer and threshold
task automatic zdrop_clone(input tb_job_t t, input int zdrop, output tb_job_t copy);
  copy = t;
  copy.tag = 32'h5A00_0000 + serial;
  serial++;
  copy.job.zdrop  = zdrop;
  copy.cigar_addr = allocate(4 * copy.cigar_cap + 4, 4, 255);
  u_mem.allow_writes(copy.cigar_addr, copy.cigar_addr + 4 * copy.cigar_cap - 1);
  plan_job(copy);
endtask

task automatic zdrop_submit(inout tb_job_t t, input string what);
  $display("z-drop case %s: %s Z %0d, expected %s%s", what, describe(t), t.job.zdrop,
           t.expected.dropped ? $sformatf("drop row %0d, ", t.expected.drop_row) : "",
           ref_result_string(t.expected));
  if (zdrop_off && t.job.zdrop != 0) begin
    t.job.zdrop = 0;
    plan_job(t);
  end
  submit(t);
endtask

// The job is compared with its twin, submitted on its own, once both completions are in.
task automatic zdrop_submit_twin(inout tb_job_t t, input tb_job_t plain, input string what);
  zdrop_twin_t pair;
  zdrop_submit(t, what);
  pair.tag  = t.tag;
  pair.twin = plain.tag;
  pair.what = what;
  zdrop_twins.push_back(pair);
endtask

task automatic zdrop_check_twins();
  tb_cpl_t c;
  tb_cpl_t p;
  foreach (zdrop_twins[k]) begin
    if (!kept_cpl.exists(zdrop_twins[k].tag) || !kept_cpl.exists(zdrop_twins[k].twin)) begin
      fail($sformatf("%s: a completion of the pair is missing", zdrop_twins[k].what));
      continue;
    end
    c = kept_cpl[zdrop_twins[k].tag];
    p = kept_cpl[zdrop_twins[k].twin];
    if (c.status != p.status || c.score_only != p.score_only || c.dropped != p.dropped ||
c.drop_row != p.drop_row || c.score != p.score || c.query_start != p.query_start ||
c.query_end != p.query_end || c.target_start != p.target_start ||
c.target_end != p.target_end || c.cigar_words != p.cigar_words ||
kept_cigar[zdrop_twins[k].tag] != kept_cigar[zdrop_twins[k].twin])
      fail($sformatf(
           "%s: %s%s score %0d q %0d..%0d t %0d..%0d %s, with Z = 0 %s score %0d q %0d..%0d t %0d..%0d %s",
           zdrop_twins[k].what,
           status_name(
               c.status
           ),
           c.dropped ? $sformatf(
               " dropped at %0d", c.drop_row
           ) : "",
           c.score,
           c.query_start,
           c.query_end,
           c.target_start,
           c.target_end,
           kept_cigar[zdrop_twins[k].tag],
           status_name(
               p.status
           ),
           p.score,
           p.query_start,
           p.query_end,
           p.target_start,
           p.target_end,
           kept_cigar[zdrop_twins[k].twin]
           ));
  end
  zdrop_twins.delete();
endtask

// A pair of `rows` bases whose good prefix ends one to six rows before `drop_row`, and a
// threshold drawn from the window that the model gives for that row.
task automatic placed_job(input int mode, input int group_log2, input bit score_only,
                          input int rows, input int drop_row, input int band_width,
                          input int band_shift, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  int z_min;
  int z_max;
  int prefix;
  int cols;
  bit found;
  found = 0;
  for (int attempt = 0; attempt < 60 && !found; attempt++) begin
    prefix = ref_max(1, drop_row - $urandom_range(1, 6));
    cols   = rows + $urandom_range(0, band_width / 2 - 1);
    prefix_pair(rows, cols, prefix, q, s);
    t = new_job(mode, group_log2, score_only, q, s, -(band_width / 2), band_width);
    ref_set_band(t.job, band_shift, group_log2, PES_PER_CORE);
    if (band_shift > 0) t.job.band_lo = band_lo_within_reach(t.job, t.job.band_lo);
    if (ref_job_invalid(t.job, group_log2)) continue;
    zdrop_trace_of(t.job, bests, trace);
    found = zdrop_window(trace, drop_row, z_min, z_max);
  end
  if (!found)
    fail($sformatf("mode %0d, %0d rows: no pair drops at row %0d", mode, rows, drop_row));
  t.job.zdrop = found ? $urandom_range(z_min, z_max) : 1;
  place_job(t, -1);
  if (!t.expected.dropped || t.expected.drop_row != drop_row)
    fail($sformatf(
         "%s Z %0d: the model drops at row %0d, the case wants row %0d",
         describe(
             t
         ),
         t.job.zdrop,
         t.expected.dropped ? t.expected.drop_row : -1,
         drop_row
         ));
endtask

function automatic int pass_rows_of(input int group_log2);
  return PES_PER_CORE << group_log2;
endfunction

function automatic int largest_group();
  int group_log2;
  group_log2 = 0;
  while (group_log2 < 4 && (2 << group_log2) <= NUM_CORES) group_log2++;
  return group_log2;
endfunction

// dropping pairs on every group size, traceback and score-only, and adaptive

task automatic test_zdrop_pairs();
  tb_job_t t;
  int groups[$];
  int rows;
  int width;
  zdrop_start(5, 5);
  groups = '{0, 1, 2, 4};
  foreach (groups[k]) begin
    if ((1 << groups[k]) > NUM_CORES) continue;
    for (int mode = 0; mode < 3; mode++) begin
      for (int score_only = 0; score_only < 2; score_only++) begin
        rows  = $urandom_range(120, 300);
        width = $urandom_range(24, 96);
        placed_job(mode, groups[k], score_only, rows, $urandom_range(rows / 8, rows - 1), width,
                   0, t);
        zdrop_submit(t, "dropping pair");
      end
    end
  end
  for (int mode = 0; mode < 3; mode++) begin
    rows = $urandom_range(150, 300);
    placed_job(mode, 1, mode == 2, rows, $urandom_range(rows / 4, rows - 1), 64, 8, t);
    zdrop_submit(t, "adaptive dropping pair");
  end

  // a CIGAR buffer of one word, which the run and the trailing soft clip overflow
  for (int mode = 0; mode < 3; mode++) begin
    rows = $urandom_range(120, 200);
    placed_job(mode, mode == 2, 0, rows, $urandom_range(rows / 4, rows - 1), 48, 0, t);
    place_job(t, 1);
    if (t.allowed != 1 << STATUS_CIGAR_OVERFLOW)
      fail($sformatf("%s: allowed mask %04h, expected CIGAR_OVERFLOW", describe(t), t.allowed));
    zdrop_submit(t, "dropping pair with a one-word CIGAR buffer");
  end
  wait_all(2000000);
  wait_idle(3000);
endtask

// drop rows at a core's first row, a pass's first row, in pass 0, in the last pass and at
// the last row

task automatic check_placement(input tb_job_t t, input string kind);
  int rows_per_pass;
  int row;
  int passes;
  bit placed;
  rows_per_pass = pass_rows_of(t.group_log2);
  row = t.expected.drop_row;
  passes = (t.job.query.size() + rows_per_pass - 1) / rows_per_pass;
  case (kind)
    "core": placed = row % PES_PER_CORE == 0 && row % rows_per_pass != 0;
    "pass": placed = row > 0 && row % rows_per_pass == 0;
    "pass 0": placed = row < rows_per_pass;
    "last pass": placed = row / rows_per_pass == passes - 1 && row != t.job.query.size() - 1;
    "last row": placed = row == t.job.query.size() - 1;
    "pass and last row": placed = row % rows_per_pass == 0 && row == t.job.query.size() - 1;
    default: placed = 0;
  endcase
  if (!t.expected.dropped || !placed)
    fail($sformatf(
         "%s: drop row %0d is not at the %s place the case wants", describe(t), row, kind));
endtask

task automatic placed_case(input int mode, input int group_log2, input bit score_only,
                           input int rows, input int drop_row, input string kind);
  tb_job_t t;
  placed_job(mode, group_log2, score_only, rows, drop_row, 48, 0, t);
  check_placement(t, kind);
  zdrop_submit(t, {"drop row at ", kind});
endtask

task automatic test_zdrop_rows();
  int pe;
  int top;
  zdrop_start(5, 5);
  pe  = PES_PER_CORE;
  top = largest_group();
  for (int mode = 0; mode < 3; mode++) begin
    // core 1 of two, and core 3 of the largest group, in pass 0
    placed_case(mode, 1, 0, 2 * pe + 40, pe, "core");
    placed_case(mode, top, mode == 1, 3 * pe + 50, 3 * pe, "core");

    // pass 2 of one core and pass 1 of two, then a last row that starts the last pass
    placed_case(mode, 0, 0, 5 * pe + 9, 2 * pe, "pass");
    placed_case(mode, 1, mode == 2, 6 * pe + 5, 2 * pe, "pass");
    placed_case(mode, 1, 0, 4 * pe + 1, 4 * pe, "pass and last row");

    placed_case(mode, 1, 0, 3 * pe + 7, pe / 2 + 3, "pass 0");

    // row 1 against B at row 0, which the local scores of one matching base cannot drop
    if (mode != REF_MODE_LOCAL) placed_case(mode, 0, mode == 1, 2 * pe + 5, 1, "pass 0");
    placed_case(mode, 0, 0, 4 * pe + pe / 2, 4 * pe + pe / 4, "last pass");
    placed_case(mode, 0, mode == 0, 3 * pe + 21, 3 * pe + 20, "last row");
  end
  wait_all(2000000);
  wait_idle(3000);
endtask

// thresholds that never drop give the completion of Z = 0

task automatic example_job(input int mode, input string query, input string target,
                           input int band_lo, input int band_width, input int zdrop,
                           output tb_job_t t);
  corner_job(query, target, mode, 0, band_lo, band_width, t);
  t.job.gap_open   = 4;
  t.job.gap_extend = 1;
  for (int q = 0; q < 5; q++)
    for (int s = 0; s < 5; s++) t.job.matrix[q*5+s] = (q == 4 || s == 4) ? -1 : (q == s) ? 2 : -4;
  t.job.zdrop = zdrop;
  place_job(t, -1);
endtask

// the model against the figures of the examples in the interface specification (Z-drop)
task automatic expect_example(input tb_job_t t, input string what, input bit dropped,
                              input int drop_row, input int score, input int query_start,
                              input int query_end, input int target_start, input int target_end,
                              input string cigar);
  ref_result_t r;
  r = t.expected;
  if (t.allowed != 1 << STATUS_OK || r.dropped != dropped || r.drop_row != drop_row ||
r.score != score || r.query_start != query_start || r.query_end != query_end ||
r.target_start != target_start || r.target_end != target_end ||
ref_cigar_string(
          r.cigar
      ) != cigar)
    fail($sformatf(
         "%s: the model gives %s%s, the example %s score %0d q %0d..%0d t %0d..%0d %s",
         what,
         r.dropped ? $sformatf(
             "drop row %0d, ", r.drop_row
         ) : "",
         ref_result_string(
             r
         ),
         dropped ? $sformatf(
             "drop row %0d,", drop_row
         ) : "",
         score,
         query_start,
         query_end,
         target_start,
         target_end,
         cigar
         ));
endtask

// a job at Z = 0 and its twins at the smallest threshold that keeps it and at the largest
task automatic high_twins(input tb_job_t plain, input string what);
  tb_job_t t;
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  int floor_z;
  t = plain;
  zdrop_submit(t, {what, ", Z = 0"});
  zdrop_trace_of(plain.job, bests, trace);
  floor_z = zdrop_floor(trace);
  if (floor_z == 0) begin
    fail($sformatf("%s: %s drops at any threshold", what, describe(plain)));
    return;
  end
  zdrop_clone(plain, floor_z, t);
  if (t.expected.dropped) fail($sformatf("%s: the model drops at Z %0d", what, floor_z));
  zdrop_submit_twin(t, plain, {what, ", smallest Z that keeps it"});
  zdrop_clone(plain, ZDROP_MAX, t);
  if (t.expected.dropped) fail($sformatf("%s: the model drops at Z %0d", what, ZDROP_MAX));
  zdrop_submit_twin(t, plain, {what, ", Z = 65535"});
endtask

task automatic test_zdrop_high();
  tb_job_t t;
  tb_job_t plain;
  byte unsigned q[$];
  byte unsigned s[$];
  string names[3];
  names = '{"local", "global", "semi-global"};
  zdrop_start(5, 5);

  // the drop example in every mode, and its Z = 0 result in semi-global mode
  for (int mode = 0; mode < 3; mode++) begin
    example_job(mode, "ACGTACGGGG", "ACGTACTTTT", -1, 3, 6, t);
    expect_example(t, {names[mode], " drop example"}, 1, 7, 12, 0, 6, 0, 6, "6M4S");
    zdrop_submit(t, {names[mode], " drop example"});
  end
  example_job(REF_MODE_SEMI, "ACGTACGGGG", "ACGTACTTTT", -1, 3, 0, t);
  expect_example(t, "semi-global drop example at Z = 0", 0, 0, -4, 0, 10, 0, 10, "10M");
  zdrop_submit(t, "semi-global drop example at Z = 0");

  // the global end cell that no row best holds, at Z = 0, 1 and 65535
  example_job(REF_MODE_GLOBAL, "ACGT", "ACGTA", -1, 4, 0, plain);
  expect_example(plain, "ACGT against ACGTA", 0, 0, 3, 0, 4, 0, 5, "4M1D");
  zdrop_submit(plain, "ACGT against ACGTA at Z = 0");
  zdrop_clone(plain, 1, t);
  expect_example(t, "ACGT against ACGTA at Z = 1", 0, 0, 3, 0, 4, 0, 5, "4M1D");
  zdrop_submit_twin(t, plain, "ACGT against ACGTA at Z = 1");
  zdrop_clone(plain, ZDROP_MAX, t);
  expect_example(t, "ACGT against ACGTA at Z = 65535", 0, 0, 3, 0, 4, 0, 5, "4M1D");
  zdrop_submit_twin(t, plain, "ACGT against ACGTA at Z = 65535");

  // pairs that would drop and random pairs, on one and two cores
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    for (int mode = 0; mode < 3; mode++) begin
      prefix_pair(200, 210, $urandom_range(40, 120), q, s);
      plain = new_job(mode, group_log2, mode == 1, q, s, -24, 48);
      place_job(plain, -1);
      high_twins(plain, $sformatf("%s prefix pair on %0d cores", names[mode], 1 << group_log2));
      random_job(plain, mode, group_log2, 0, $urandom_range(100, 250), $urandom_range(100, 250),
                 96);
      high_twins(plain, $sformatf("%s random pair on %0d cores", names[mode], 1 << group_log2));
    end
  end

  // an adaptive global job that ends UNREACHED
  unreached_job(REF_MODE_GLOBAL, 0, 0, plain);
  high_twins(plain, "adaptive global job that ends UNREACHED");
  wait_all(2000000);
  wait_idle(3000);
  zdrop_check_twins();
endtask

// ties with B, rows that are skipped, and a large e times a far diagonal

// the prefix ends at row k - 1, and row k ties it through a substitution that scores 0
task automatic tie_job(input int mode, input int group_log2, input int tie_row,
                       output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  int prefix;
  int rows;
  int z_min;
  int z_max;
  bit found;
  found = 0;
  for (int attempt = 0; attempt < 60 && !found; attempt++) begin
    prefix = tie_row;
    rows   = prefix + $urandom_range(40, 60);
    prefix_pair(rows, rows + $urandom_range(0, 15), prefix, q, s);
    q[prefix] = 0;
    s[prefix] = 1;
    t = new_job(mode, group_log2, 0, q, s, -16, 32);
    t.job.matrix[0*5+1] = 0;
    zdrop_trace_of(t.job, bests, trace);
    if (!bests[prefix].taken || bests[prefix].score != trace.best_score[prefix] ||
trace.best_row[prefix] != prefix - 1)
      continue;
    for (
        int row = prefix + 1;
        row < bests.size() && trace.best_row[row] == prefix - 1 && !found;
        row++
    ) begin
      found = zdrop_window(trace, row, z_min, z_max);
      if (found) t.job.zdrop = $urandom_range(z_min, z_max);
    end
  end
  if (!found) fail($sformatf("mode %0d: no tie case found", mode));
  place_job(t, -1);
  if (!t.expected.dropped || t.expected.end_row != prefix - 1 || t.expected.drop_row <= prefix)
    fail($sformatf(
         "%s Z %0d: the model gives %s, B should stay at row %0d",
         describe(
             t
         ),
         t.job.zdrop,
         ref_result_string(
             t.expected
         ),
         prefix - 1
         ));
endtask

// Rows 0 to 24 have no computed cell, the pair aligns on diagonal -40 from row 40, and its
// tail is unrelated. The first row that is not skipped sets B.
task automatic leading_gap_job(input int mode, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  byte unsigned tail[$];
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  int z_min;
  int z_max;
  int first;
  bit found;
  found = 0;
  for (int attempt = 0; attempt < 60 && !found; attempt++) begin
    random_bases(150, s);
    random_bases(40, q);
    for (int k = 0; k < 80; k++) q.push_back(s[k]);
    random_bases(70, tail);
    q = {q, tail};
    t = new_job(mode, 0, 0, q, s, -56, 32);
    if (ref_job_invalid(t.job, 0)) continue;
    zdrop_trace_of(t.job, bests, trace);
    first = 0;
    while (first < bests.size() && !bests[first].taken) first++;
    for (int row = 120; row < bests.size() && !found; row++) begin
      found = zdrop_window(trace, row, z_min, z_max);
      if (found) t.job.zdrop = $urandom_range(z_min, z_max);
    end
  end
  if (!found || first != 25) fail($sformatf("mode %0d: no leading gap case found", mode));
  place_job(t, -1);
  if (!t.expected.dropped)
    fail($sformatf("%s Z %0d: the model keeps the job", describe(t), t.job.zdrop));
endtask

// The pair aligns to the window's last column, and rows 136 on have no computed cell. A row
// without cells that counted as NEG_INF or as 0 would drop the job.
task automatic trailing_gap_job(output tb_job_t plain, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  byte unsigned tail[$];
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  random_bases(120, s);
  q = s;
  random_bases(80, tail);
  q = {q, tail};
  plain = new_job(REF_MODE_LOCAL, 0, 0, q, s, -16, 32);
  place_job(plain, -1);
  zdrop_trace_of(plain.job, bests, trace);
  for (int row = 136; row < bests.size(); row++)
    if (bests[row].cells)
      fail($sformatf("%s: row %0d has a computed cell", describe(plain), row));
  zdrop_clone(plain, zdrop_floor(trace), t);
endtask

// an adaptive job whose band loses its path, kept to the end and dropped before the loss
task automatic lost_path_jobs(input int mode);
  tb_job_t plain;
  tb_job_t t;
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  int lost;
  int z_min;
  int z_max;
  bit found;
  found = 0;
  for (int attempt = 0; attempt < 8 && !found; attempt++) begin
    unreached_job(mode, 0, 0, plain);
    zdrop_trace_of(plain.job, bests, trace);
    lost = 0;
    while (lost < bests.size() && !(bests[lost].cells && !bests[lost].taken)) lost++;
    if (lost == bests.size()) continue;
    for (int row = lost - 1; row > 0 && !found; row--) begin
      found = zdrop_window(trace, row, z_min, z_max);
      if (found) zdrop_clone(plain, $urandom_range(z_min, z_max), t);
    end
  end
  if (!found) begin
    fail($sformatf("mode %0d: no unreached job with a drop before its band lost the path", mode));
    return;
  end
  if (!t.expected.dropped || !t.allowed[STATUS_OK])
    fail($sformatf(
         "%s Z %0d: the model gives %s", describe(t), t.job.zdrop, ref_result_string(t.expected)
         ));
  zdrop_submit(t, "dropped before the band lost its path");
  zdrop_submit(plain, "band that lost its path at Z = 0");
  zdrop_clone(plain, zdrop_floor(trace), t);
  if (t.expected.dropped || t.allowed != 1 << STATUS_UNREACHED)
    fail($sformatf(
         "%s Z %0d: the model gives %s", describe(t), t.job.zdrop, ref_result_string(t.expected)
         ));
  zdrop_submit_twin(t, plain, $sformatf(
                    "mode %0d, NEG_INF rows after the band lost its path", mode));
endtask

// A pair whose row bests leave B's diagonal with e near 255. In local mode rows 30 to 49 copy the
// target 280 columns to the right, and in semi-global mode the target repeats the prefix there
// more weakly, so that four rows on diagonal 280 stay below B. In global mode, where the boundary
// makes far diagonals too costly, a one-base deletion after the prefix moves the row bests one
// diagonal off. With `again` the pair comes back to B's diagonal later and drops there.
task automatic far_pair(input int mode, input bit again, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  int rows;
  case (mode)
    REF_MODE_LOCAL, REF_MODE_SEMI: begin
      random_bases(439, s);
      random_bases(120, q);
      for (int k = 0; k < 30; k++) q[k] = s[k];
      if (mode == REF_MODE_LOCAL) begin
        for (int r = 30; r < 50; r++) q[r] = s[r+280];
        if (again) for (int r = 70; r < 85; r++) q[r] = s[r];
      end else begin
        for (int k = 0; k < 30; k++) s[280+k] = s[k];
        s[283] = (s[3] + 1) % 4;
        s[297] = (s[17] + 1) % 4;
        for (int r = 30; r < 34; r++) begin
          q[r] = s[r+280];
          if (s[r] == q[r]) s[r] = (q[r] + 1) % 4;
        end
        if (again) for (int r = 60; r < 80; r++) q[r] = s[r];
      end
      t = new_job(mode, 0, 0, q, s, -320, 640);
    end
    default: begin
      rows = again ? 60 : 30;
      random_bases(rows + 4, s);
      for (int k = 10; k < 20; k++) while (s[k] == s[k-1]) s[k] = $urandom_range(0, 3);
      random_bases(rows, q);
      for (int k = 0; k < 10; k++) q[k] = s[k];
      for (int m = 0; m < 8; m++) q[10+m] = s[11+m];
      t = new_job(mode, 0, 0, q, s, -8, 16);
      t.job.gap_open = 0;
      for (int k = 0; k < 25; k++)
      t.job.matrix[k] = (k / 5 == 4 || k % 5 == 4) ? -1 : (k / 5 == k % 5) ? 31 : -32;
    end
  endcase
  t.job.gap_extend = 255 - $urandom_range(0, 5);
endtask

// A row before `last` whose H_B - H_r is above Z and whose distance term keeps it, with the
// term above 65535 when `wide`.
function automatic bit distance_decides(input ref_job_t job, input zdrop_trace_t trace,
                                        input int last, input int zdrop, input bit wide);
  longint term;
  for (int i = 0; i < last && i < trace.measure.size(); i++) begin
    if (trace.measure[i] == ZDROP_UNTESTED) continue;
    term = longint'(job.gap_extend) * trace.distance[i];
    if (trace.measure[i] <= zdrop && trace.measure[i] + term > zdrop && (!wide || term > ZDROP_MAX))
      return 1;
  end
  return 0;
endfunction

task automatic far_diagonal_jobs(input int mode);
  tb_job_t plain;
  tb_job_t t;
  zdrop_row_t bests[$];
  zdrop_trace_t trace;
  int floor_z;
  int z_min;
  int z_max;
  bit wide;
  bit found;
  wide  = mode != REF_MODE_GLOBAL;

  found = 0;
  for (int attempt = 0; attempt < 20 && !found; attempt++) begin
    far_pair(mode, 0, plain);
    zdrop_trace_of(plain.job, bests, trace);
    floor_z = zdrop_floor(trace);
    found   = floor_z > 0 && distance_decides(plain.job, trace, bests.size(), floor_z, wide);
  end
  if (found) begin
    place_job(plain, -1);
    zdrop_submit(plain, "far diagonals at Z = 0");
    zdrop_clone(plain, floor_z, t);
    zdrop_submit_twin(t, plain, $sformatf(
                      "mode %0d, e %0d, far diagonals kept", mode, plain.job.gap_extend));
  end else fail($sformatf("mode %0d: no far diagonal case found that keeps the job", mode));

  found = 0;
  for (int attempt = 0; attempt < 20 && !found; attempt++) begin
    far_pair(mode, 1, plain);
    zdrop_trace_of(plain.job, bests, trace);
    for (int row = 1; row < bests.size() && !found; row++)
    found = zdrop_window(trace, row, z_min, z_max) &&
        distance_decides(plain.job, trace, row, z_min, wide);
  end
  if (found) begin
    place_job(plain, -1);
    zdrop_clone(plain, z_min, t);
    if (!t.expected.dropped)
      fail($sformatf("%s Z %0d: the model keeps the job", describe(t), t.job.zdrop));
    zdrop_submit(t, $sformatf(
                 "mode %0d, e %0d, dropped after far diagonals", mode, plain.job.gap_extend));
  end else fail($sformatf("mode %0d: no far diagonal case found that drops the job", mode));
endtask

task automatic test_zdrop_ties();
  tb_job_t t;
  tb_job_t plain;
  zdrop_start(5, 5);
  for (int mode = 0; mode < 3; mode++) begin
    tie_job(mode, mode == 2, $urandom_range(30, 90), t);
    zdrop_submit(t, "row best equal to H_B");
    leading_gap_job(mode, t);
    zdrop_submit(t, "leading rows without cells");
  end

  // the tie on the first row of a pass and of the second core
  tie_job(REF_MODE_LOCAL, 0, 2 * PES_PER_CORE, t);
  zdrop_submit(t, "row best equal to H_B at the start of a pass");
  tie_job(REF_MODE_GLOBAL, 1, PES_PER_CORE, t);
  zdrop_submit(t, "row best equal to H_B at the start of a core");
  tie_job(REF_MODE_SEMI, 1, 2 * PES_PER_CORE, t);
  zdrop_submit(t, "row best equal to H_B at the start of a pass");

  trailing_gap_job(plain, t);
  zdrop_submit(plain, "trailing rows without cells at Z = 0");
  zdrop_submit_twin(t, plain, "trailing rows without cells");
  for (int mode = REF_MODE_GLOBAL; mode <= REF_MODE_SEMI; mode++) lost_path_jobs(mode);
  for (int mode = 0; mode < 3; mode++) far_diagonal_jobs(mode);
  wait_all(2000000);
  wait_idle(3000);
  zdrop_check_twins();
endtask

// cells of the passes that a dropped job runs, one job at a time

task automatic cells_case(input int mode, input int group_log2, input bit score_only,
                          input int passes, input int drop_pass, input int band_shift);
  int rows_per_pass;
  int rows;
  int drop_row;
  rows_per_pass = pass_rows_of(group_log2);
  rows = (passes - 1) * rows_per_pass + $urandom_range(5, rows_per_pass - 1);
  drop_row = drop_pass * rows_per_pass + $urandom_range(rows_per_pass / 2, rows_per_pass - 1);
  cells_run(mode, group_log2, score_only, rows, drop_row, 48, band_shift);
endtask

task automatic cells_run(input int mode, input int group_log2, input bit score_only,
                         input int rows, input int drop_row, input int band_width,
                         input int band_shift);
  tb_job_t t;
  int rows_per_pass;
  int passes;
  int drop_pass;
  int run;
  int offsets[$];
  longint unsigned cycles;
  longint unsigned cells;
  longint unsigned active;
  longint expected;
  longint run_steps;
  longint more_steps;
  rows_per_pass = pass_rows_of(group_log2);
  passes = (rows + rows_per_pass - 1) / rows_per_pass;
  drop_pass = drop_row / rows_per_pass;
  placed_job(mode, group_log2, score_only, rows, drop_row, band_width, band_shift, t);
  run = zdrop_off ? passes : ref_min(drop_pass + 2, passes);
  if (!zdrop_off && ref_zdrop_passes(t.job, t.expected) != run)
    fail($sformatf(
         "%s: the model runs %0d passes, the case wants %0d",
         describe(
             t
         ),
         ref_zdrop_passes(
             t.job, t.expected
         ),
         run
         ));
  reg_write(REG_PERF_CTRL, 2);
  zdrop_submit(t, $sformatf("cells of %0d passes of %0d", run, passes));
  wait_all(1000000);
  wait_idle(3000);
  read_perf(cycles, cells, active);
  expected = zdrop_off ? ref_computed_cells(t.job) : ref_zdrop_cells(t.job, t.expected);
  $display(
      "%0d-core job, %0d passes, drop in pass %0d: PERF_CELLS %0d, expected %0d, all passes %0d",
      1 << group_log2, passes, drop_pass, cells, expected, ref_computed_cells(t.job));
  if (cells != expected)
    fail($sformatf(
         "%s Z %0d: PERF_CELLS %0d, expected %0d", describe(t), t.job.zdrop, cells, expected));

  // PERF_ACTIVE reaches the schedule of the passes that run and stays short of one more pass
  if (band_shift == 0 && !zdrop_traffic) begin
    run_steps  = schedule_active(truncated(t, run), offsets);
    more_steps = schedule_active(truncated(t, run + 1), offsets);
    if (active < run_steps || (run < passes && active >= more_steps))
      fail($sformatf(
           "%s Z %0d: PERF_ACTIVE %0d, the schedule gives %0d for %0d passes and %0d for one more",
           describe(
               t
           ),
           t.job.zdrop,
           active,
           run_steps,
           run,
           more_steps
           ));
  end
endtask

// the job cut after its first `passes` passes, for the schedule of the rows they hold
function automatic tb_job_t truncated(input tb_job_t t, input int passes);
  int rows;
  rows = ref_min(t.job.query.size(), passes * pass_rows_of(t.group_log2));
  while (t.job.query.size() > rows) void'(t.job.query.pop_back());
  return t;
endfunction

task automatic test_zdrop_cells();
  zdrop_start(5, 5);
  if (!zdrop_traffic) u_mem.set_fixed_latency(2);
  for (int mode = 0; mode < 3; mode++) begin
    cells_case(mode, 0, 0, 6, 1, 0);
    cells_case(mode, 0, mode == 1, 6, 4, 0);
    cells_case(mode, 1, mode == 2, 4, 0, 0);
  end
  cells_case(REF_MODE_SEMI, 1, 0, 5, 1, 8);
  cells_case(REF_MODE_LOCAL, 0, 0, 4, 0, 0);
  cells_case(REF_MODE_GLOBAL, 0, 1, 3, 0, 0);

  // a band wide enough that the first PEs would start the next pass before the last ones end
  cells_run(REF_MODE_LOCAL, 0, 0, 4 * PES_PER_CORE + 9, PES_PER_CORE + 5, 96, 0);

  // the example of Passes and transfers at 64 PEs: 1,024 rows, a drop at row 150, passes 0 to 3
  cells_run(REF_MODE_LOCAL, 0, 1, 16 * PES_PER_CORE, 2 * PES_PER_CORE + 22 * PES_PER_CORE / 64,
            48, 0);
endtask

`MSW_TOP_TEST("zdrop_pairs", test_zdrop_pairs())
`MSW_TOP_TEST("zdrop_rows", test_zdrop_rows())
`MSW_TOP_TEST("zdrop_high", test_zdrop_high())
`MSW_TOP_TEST("zdrop_ties", test_zdrop_ties())
`MSW_TOP_TEST("zdrop_cells", test_zdrop_cells())
