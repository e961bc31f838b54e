// adaptive band jobs

function automatic string offsets_text(input int offsets[$]);
  string text;
  text = "";
  foreach (offsets[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", offsets[k])};
  return text;
endfunction

function automatic tb_job_t band_new_job(
    input int mode, input int group_log2, input bit score_only, input byte unsigned query[$],
    input byte unsigned target[$], input int band_lo, input int band_width, input int band_shift);
  tb_job_t t;
  t = new_job(mode, group_log2, score_only, query, target, band_lo, band_width);
  ref_set_band(t.job, band_shift, group_log2, PES_PER_CORE);
  return t;
endfunction

// The model's offsets go into the log with the case, so a failing completion can be replayed
// from the log alone.
task automatic band_submit(inout tb_job_t t);
  int offsets[$];
  if (t.allowed == 1 << STATUS_INVALID) begin
    $display("band case %s: INVALID", describe(t));
  end else begin
    ref_pass_offsets(t.job, offsets);
    $display("band case %s: offsets %s, expected %s", describe(t), offsets_text(offsets),
             ref_result_string(t.expected));
  end
  submit(t);
endtask

// an unreachable end cell has no walk in the specification, so no case may hold one
task automatic band_check_case(input tb_job_t t, input string what);
  if (t.job.mode != REF_MODE_LOCAL && t.allowed != 1 << STATUS_INVALID &&
      t.expected.score == REF_NEG_INF)
    fail($sformatf("%s: %s ends at NEG_INF in the model", describe(t), what));
endtask

function automatic int band_lo_within_reach(input ref_job_t job, input int band_lo);
  int passes;
  int lo_min;
  int lo_max;
  if (job.mode == REF_MODE_LOCAL) return band_lo;
  passes = ref_passes(job);
  ref_reach(job, ref_step(job), passes, ref_min(1, passes - 1), lo_min, lo_max);
  return ref_max(lo_min, ref_min(lo_max, band_lo));
endfunction

function automatic void band_reach_of_pass(input ref_job_t job, input int pass, output int lo_min,
                                           output int lo_max);
  ref_reach(job, ref_step(job), ref_passes(job), pass, lo_min, lo_max);
endfunction

// best static score at the same width, at the job's offset or centred on the end diagonal
function automatic int static_best(input tb_job_t t);
  ref_job_t job;
  ref_result_t res;
  int best;
  int offsets[2];
  best = REF_NEG_INF;
  offsets[0] = t.job.band_lo;
  offsets[1] = int'(t.job.target.size()) - int'(t.job.query.size()) - t.job.band_width / 2;
  foreach (offsets[k]) begin
    job = t.job;
    job.band_shift = 0;
    job.band_lo = offsets[k];
    if (ref_job_invalid(job, t.group_log2)) continue;
    ref_score(job, res);
    if (res.score > best) best = res.score;
  end
  return best;
endfunction

// A pair whose path drifts by half the step a pass in the given direction, so that the band
// can follow it, drawn again until the static band at the same width scores lower
task automatic moving_job(input int mode, input int group_log2, input bit score_only,
                          input int query_len, input int band_width, input int band_shift,
                          input int direction, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  int drift;
  bit found;
  drift = direction *
      ref_min(250, 500 * ref_min(band_shift, band_width / 2) / (PES_PER_CORE << group_log2));
  found = 0;
  for (int attempt = 0; attempt < 8 && !found; attempt++) begin
    ref_drifting_pair(query_len, query_len + query_len / 3 + 64, 30, drift, q, s);
    t = band_new_job(mode, group_log2, score_only, q, s, -band_width / 2, band_width, band_shift);
    place_job(t, -1);
    found = t.allowed != 1 << STATUS_INVALID && t.expected.score > static_best(t);
  end
  if (!found) fail($sformatf("%s: no pair found that the static band scores lower", describe(t)));
  band_check_case(t, "moving case");
endtask

// A query that drifts about 110 columns off its first diagonal, more than half of W = 128. A
// pair is drawn again until the static band scores lower than the adaptive one.
task automatic drift_job(input int mode, input int group_log2, input int band_shift,
                         input int direction, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  int rows;
  int query_len;
  int drift;
  int band_lo;
  int fixed;
  bit found;
  rows = PES_PER_CORE << group_log2;
  query_len = ref_max(3 * rows + rows / 2, 600);
  drift = direction * ref_min(200, 110000 / query_len);
  found = 0;
  for (int attempt = 0; attempt < 8 && !found; attempt++) begin
    ref_drifting_pair(query_len, query_len + query_len / 4 + 64, 30, drift, q, s);
    if (mode == REF_MODE_GLOBAL) begin
      while (s.size() > query_len + query_len * drift / 1000) void'(s.pop_back());
    end
    t = band_new_job(mode, group_log2, 0, q, s, -64, 128, band_shift);
    band_lo = band_lo_within_reach(t.job, -64);
    t.job.band_lo = band_lo;
    place_job(t, -1);
    fixed = static_best(t);
    found = t.allowed != 1 << STATUS_INVALID && t.expected.score > fixed;
  end
  if (!found)
    fail($sformatf("%s: no drifting pair found that the static band scores lower", describe(t)));
  band_check_case(t, "drifting pair");
endtask

// drifting pairs on groups of 1 and 4 cores, or of 16 cores alone

task automatic test_band_drift(input int first_log2, input int last_log2);
  tb_job_t t;
  int shifts[2];
  start(6, 6);
  shifts = '{16, 64};
  for (int group_log2 = first_log2; group_log2 <= last_log2; group_log2 += 2) begin
    foreach (shifts[k]) begin
      for (int mode = 0; mode < 3; mode++) begin
        drift_job(mode, group_log2, shifts[k], ((mode + k) % 2 == 0) ? 1 : -1, t);
        band_submit(t);
      end
    end
  end
  wait_all(3000000);
  wait_idle(3000);
endtask

// A 2,048-column band on one core whose path lies 124 steps off the band's centre, so every
// decision moves by the full step of 64. To the left the last core writes fewer spill cells
// than the first core reads.

task automatic spill_job(input int mode, input int direction, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  int offsets[$];
  int moved;
  ref_random_pair(5 * PES_PER_CORE, 2200, 30, 0, q, s);
  s = {q, s[5*PES_PER_CORE:$]};
  t = band_new_job(mode, 0, 0, q, s, -1024 + direction * 124, 2048, 64);
  place_job(t, -1);
  ref_pass_offsets(t.job, offsets);
  moved = (offsets.size() > 2) ? offsets[2] - offsets[1] : 0;
  if (moved != -64 * direction)
    fail($sformatf(
         "%s: first decision moves %0d, the case needs %0d", describe(t), moved, -64 * direction));
  band_check_case(t, "spill case");
endtask

task automatic test_band_spill();
  tb_job_t t;
  start(6, 6);
  spill_job(REF_MODE_LOCAL, 1, t);
  band_submit(t);
  spill_job(REF_MODE_SEMI, 1, t);
  band_submit(t);
  spill_job(REF_MODE_LOCAL, -1, t);
  band_submit(t);
  wait_all(1000000);
  wait_idle(3000);
endtask

// a shift of 64 on a 32-column band, which the step of 16 keeps attached to the band above

task automatic test_band_detach();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  start(6, 6);
  for (int direction = -1; direction <= 1; direction += 2) begin
    ref_drifting_pair(8 * PES_PER_CORE, 10 * PES_PER_CORE, 30, 150 * direction, q, s);
    t = band_new_job(REF_MODE_SEMI, 0, 0, q, s, -16, 32, 64);
    place_job(t, -1);
    band_check_case(t, "detach case");
    band_submit(t);
  end
  wait_all(1000000);
  wait_idle(3000);
endtask

// Global, Nq = Nt = 16 passes of one core, W = 32 and S = 64, with a path that drifts right by
// 8% while the end cell stays on diagonal 0, so the reach interval must pull the band back.
// A faster drift leaves a 32-column band behind within the two passes of the lag.

task automatic test_band_reach();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int offsets[$];
  int lo_min;
  int lo_max;
  int clipped;
  start(6, 6);
  for (int trial = 0; trial < 2; trial++) begin
    clipped = 0;
    for (int attempt = 0; attempt < 8 && clipped == 0; attempt++) begin
      ref_drifting_pair(16 * PES_PER_CORE, 20 * PES_PER_CORE, 30, 80, q, s);
      s = s[0:16*PES_PER_CORE-1];
      t = band_new_job(REF_MODE_GLOBAL, 0, trial, q, s, -16, 32, 64);
      place_job(t, -1);
      ref_pass_offsets(t.job, offsets);
      for (int p = 2; p < offsets.size(); p++) begin
        band_reach_of_pass(t.job, p, lo_min, lo_max);
        if (offsets[p] == lo_max) clipped++;
      end
    end
    if (clipped == 0)
      fail($sformatf("%s: offsets %s never meet the reach limit", describe(t), offsets_text(offsets)
           ));
    band_check_case(t, "reach case");
    band_submit(t);
  end
  wait_all(1000000);
  wait_idle(3000);
endtask

// The band of the third pass moves left so that its first row starts below column 0. The path
// starts at (2N, 0), whose diagonal source is the column -1 boundary cell of the row above.
// At 16 PEs this is local with W = 64, S = 8 and lo = -31.

task automatic column0_job(input int mode, output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  byte unsigned run[$];
  int rows;
  int offsets[$];
  rows = PES_PER_CORE;
  random_bases(64, s);
  q.delete();
  for (int i = 0; i < 2 * rows + 48; i++) q.push_back(4);
  for (int k = 0; k < 8; k++) q[rows-8+k] = s[k];
  for (int k = 0; k < 40; k++) q[2*rows+k] = s[k];
  t = band_new_job(mode, 0, 0, q, s, 1 - 2 * rows, 4 * rows, 8);
  place_job(t, -1);
  band_check_case(t, "column 0 case");
  ref_pass_offsets(t.job, offsets);
  if (offsets.size() < 3 || offsets[2] >= offsets[1] || 2 * rows + offsets[2] > 0)
    fail($sformatf(
         "%s: offsets %s do not take pass 2 left of column 0", describe(t), offsets_text(offsets)));
  if (mode == REF_MODE_LOCAL && t.expected.query_start != 2 * rows)
    fail($sformatf(
         "%s: the path starts at row %0d, the case needs %0d",
         describe(
             t
         ),
         t.expected.query_start,
         2 * rows
         ));
endtask

task automatic test_band_column0();
  tb_job_t t;
  start(6, 6);
  column0_job(REF_MODE_LOCAL, t);
  band_submit(t);
  column0_job(REF_MODE_GLOBAL, t);
  band_submit(t);
  wait_all(1000000);
  wait_idle(3000);
endtask

// query three times longer than the target window, semi-global at the upper reach limit and
// local with the band leaving the window

task automatic test_band_window();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int offsets[$];
  int lo_min;
  int lo_max;
  start(6, 6);
  ref_drifting_pair(6 * PES_PER_CORE, 2 * PES_PER_CORE, 30, -600, q, s);

  t = band_new_job(REF_MODE_SEMI, 0, 0, q, s, 0, 64, 16);
  band_reach_of_pass(t.job, 1, lo_min, lo_max);
  t.job.band_lo = lo_max;
  place_job(t, -1);
  band_check_case(t, "window case");
  ref_pass_offsets(t.job, offsets);
  for (int p = 2; p < offsets.size(); p++) begin
    band_reach_of_pass(t.job, p, lo_min, lo_max);
    if (offsets[p] != lo_max)
      fail($sformatf(
           "%s: pass %0d at %0d, below the reach limit %0d", describe(t), p, offsets[p], lo_max));
  end
  band_submit(t);

  t = band_new_job(REF_MODE_LOCAL, 0, 0, q, s, -32, 64, 16);
  place_job(t, -1);
  band_submit(t);
  wait_all(1000000);
  wait_idle(3000);
endtask

// decisions that hold and decisions capped at D

task automatic test_band_rules();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int rows;
  int offsets[$];
  start(6, 6);
  rows = PES_PER_CORE;

  // Semi-global, the rows of pass 0 left of the window. The path opens with an insertion of
  // N + 20 rows and then lies 22 steps into the band, where a move of 16 either way at pass 2
  // would lose part of it.
  random_bases(rows + 20, q);
  random_bases(3 * rows, s);
  q = {q, s[0:3*rows-21]};
  t = band_new_job(REF_MODE_SEMI, 0, 0, q, s, -rows - 42, 32, 16);
  place_job(t, -1);
  band_check_case(t, "hold case");
  ref_pass_offsets(t.job, offsets);
  if (offsets[2] != offsets[1])
    fail($sformatf("%s: pass 2 moved on a row without cells", describe(t)));
  band_submit(t);

  // Local, the rows of pass 0 all N, so the decision row's best H is 0. The path on diagonal
  // 12 would leave the band if pass 2 moved toward the row's first cell.
  random_bases(4 * rows + 12, s);
  q.delete();
  for (int i = 0; i < rows; i++) q.push_back(4);
  for (int i = rows; i < 4 * rows; i++) q.push_back(s[i+12]);
  t = band_new_job(REF_MODE_LOCAL, 0, 0, q, s, -16, 32, 16);
  place_job(t, -1);
  ref_pass_offsets(t.job, offsets);
  if (offsets[2] != offsets[1]) fail($sformatf("%s: pass 2 moved on a row of zeros", describe(t)));
  band_submit(t);

  // The path on diagonal 0 lies 40 steps right or left of the centre of a 128-column band, so
  // the first decision is capped at 16. From row 2N on the path jumps 30 diagonals the same
  // way, out of the static band.
  for (int direction = -1; direction <= 1; direction += 2) begin
    random_bases(5 * rows + 200, s);
    if (direction < 0) begin
      q = {s[0:2*rows-1], s[2*rows+30:5*rows+29]};
    end else begin
      random_bases(30, q);
      q = {s[0:2*rows-1], q, s[2*rows:5*rows-31]};
    end
    t = band_new_job(
        direction < 0 ? REF_MODE_LOCAL : REF_MODE_SEMI,
        0,
        direction > 0,
        q,
        s,
        -64 + 40 * direction,
        128,
        16
    );
    place_job(t, -1);
    ref_pass_offsets(t.job, offsets);
    if (offsets[2] - offsets[1] != -16 * direction)
      fail($sformatf(
           "%s: first decision moves %0d, the case needs %0d",
           describe(
               t
           ),
           offsets[2] - offsets[1],
           -16 * direction
           ));
    if (static_best(t) >= t.expected.score)
      fail($sformatf("%s: the static band scores as high", describe(t)));
    band_submit(t);
  end
  wait_all(1000000);
  wait_idle(3000);
endtask

// descriptors just inside and just outside the reach interval of pass 1, and S of 64 and 65

task automatic test_band_invalid();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int lo_min;
  int lo_max;
  int rows;
  start(6, 6);
  rows = PES_PER_CORE;
  ref_random_pair(4 * rows, 4 * rows, 30, 10, q, s);
  for (int mode = 1; mode < 3; mode++) begin
    t = band_new_job(mode, 0, 0, q, s, 0, 32, 16);
    band_reach_of_pass(t.job, 1, lo_min, lo_max);
    for (int k = 0; k < 4; k++) begin
      t = band_new_job(mode, 0, 0, q, s, (k < 2) ? lo_max + k : lo_min + 2 - k, 32, 16);
      place_job(t, -1);
      if ((t.allowed == 1 << STATUS_INVALID) != (k % 2 == 1))
        fail($sformatf("%s: the model's validity is not the case's", describe(t)));
      band_check_case(t, "reach limit case");
      band_submit(t);
    end
  end
  for (int shift = 64; shift <= 65; shift++) begin
    t = band_new_job(REF_MODE_LOCAL, 0, 0, q, s, -16, 32, shift);
    place_job(t, -1);
    band_submit(t);
  end
  wait_all(1000000);
  wait_idle(3000);
endtask

// walks across a pass wrap whose offset moved, along a diagonal and inside an insertion

// row of the first op of each kind that spans rows boundary-1 and boundary, from the CIGAR
function automatic int op_across(input ref_result_t res, input int boundary);
  int row;
  int length;
  int op;
  int previous_op;
  row = res.query_start;
  previous_op = -1;
  foreach (res.cigar[k]) begin
    op = res.cigar[k] & 32'hF;
    length = res.cigar[k] >> 4;
    if (op == REF_OP_S) continue;
    if (op == REF_OP_M || op == REF_OP_I) begin
      if (row < boundary && row + length > boundary) return op;
      if (row == boundary && previous_op == op) return op;
      row += length;
    end
    previous_op = op;
  end
  return -1;
endfunction

task automatic wrap_walk_job(input int group_log2, input int kind, input int mode,
                             output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  byte unsigned extra[$];
  int rows;
  int boundary;
  int offsets[$];
  bit placed;
  rows = PES_PER_CORE << group_log2;
  boundary = 3 * rows;
  placed = 0;
  for (int attempt = 0; attempt < 40 && !placed; attempt++) begin
    ref_drifting_pair(4 * rows + rows / 2, 5 * rows + 100, 30, -120, q, s);
    if (kind == REF_OP_I) begin
      random_bases(6, extra);
      q = {q[0:boundary-4], extra, q[boundary-3:$]};
    end
    if (mode == REF_MODE_GLOBAL) s = s[0:4*rows];
    t = band_new_job(mode, group_log2, 0, q, s, -32, 64, 16);
    t.job.band_lo = band_lo_within_reach(t.job, -32);
    place_job(t, -1);
    if (t.allowed == 1 << STATUS_INVALID || t.expected.empty) continue;
    ref_pass_offsets(t.job, offsets);
    placed = offsets[3] != offsets[2] && op_across(t.expected, boundary) == kind;
  end
  if (!placed)
    fail($sformatf("%s: no walk placed across the wrap into pass 3 with op %0d", describe(t), kind
         ));
  band_check_case(t, "wrap walk case");
endtask

task automatic test_band_walk();
  tb_job_t t;
  start(6, 6);
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    for (int mode = 0; mode < 3; mode++) begin
      wrap_walk_job(group_log2, REF_OP_M, mode, t);
      band_submit(t);
      wrap_walk_job(group_log2, REF_OP_I, (mode + 1) % 3, t);
      band_submit(t);
    end
  end
  wait_all(2000000);
  wait_idle(3000);
endtask

// A two-core adaptive job loses pair 0 in its first run and retries. A one-core adaptive job
// has its CIGAR writes held until the watchdog stops the first run, and its retry completes.

task automatic test_band_retry();
  tb_job_t t;
  bit seen;
  longint at;
  int rows;
  expect_clean_ras = 0;
  start(5, 5);

  // link failure
  rows = PES_PER_CORE << 1;
  moving_job(REF_MODE_LOCAL, 1, 0, 5 * rows - PES_PER_CORE / 2, 32, 16, -1, t);
  band_submit(t);
  pending[t.tag].retried = 1;
  wait_row_flit(0, 100000, seen);
  if (!seen) fail("no row flit crossed pair 0");
  hold_link(0, 0);
  wait_link_down(0, 1, 2000, at);
  repeat (400) @(posedge clk);
  release_link(0, 0);
  wait_link_down(0, 0, 2000, at);
  wait_all(1000000);
  wait_idle(5000);

  // watchdog
  rows = PES_PER_CORE;
  moving_job(REF_MODE_SEMI, 0, 0, 6 * rows, 32, 16, 1, t);
  u_mem.add_hold(t.cigar_addr, t.cigar_addr + 4 * t.cigar_cap - 1, 1);
  band_submit(t);
  pending[t.tag].retried = 1;
  ras_entries.delete();
  for (int k = 0; k < 400 && ras_kind_count(RAS_KIND_WATCHDOG) == 0; k++) begin
    repeat (1000) @(posedge clk);
    collect_ras_log();
  end
  if (ras_kind_count(RAS_KIND_WATCHDOG) == 0) fail("the held run never expired");
  u_mem.release_holds();
  wait_all(1000000);
  wait_idle(5000);
endtask

// a host abort in the middle of an adaptive job, and the same job again on the same core

task automatic test_band_abort();
  tb_job_t t;
  tb_job_t again;
  bit seen;
  start(5, 5);
  moving_job(REF_MODE_SEMI, 0, 0, 12 * PES_PER_CORE, 128, 32, 1, t);
  again = t;
  band_submit(t);
  pending[t.tag].allowed = 1 << STATUS_ABORTED;
  wait_read(t.target_addr, t.target_addr + 31, 50000, seen);
  if (!seen) fail("the aborted job never started");
  repeat (5 * (2 * PES_PER_CORE + 48 + 32)) @(posedge clk);
  reg_write(REG_ABORT, t.tag);
  wait_all(200000);

  again.tag = 32'h5A00_0000 + serial++;
  band_submit(again);
  wait_all(400000);
  wait_idle(3000);
endtask

// A global or semi-global job whose end cell the model leaves at NEG_INF, drawn at the build's
// rows per pass. The query is three to five passes long against a short window, so that the band
// can leave the window for a whole pass.
task automatic unreached_job(input int mode, input int group_log2, input bit score_only,
                             output tb_job_t t);
  byte unsigned q[$];
  byte unsigned s[$];
  ref_result_t res;
  int rows;
  int lo_min;
  int lo_max;
  bit found;
  rows  = PES_PER_CORE << group_log2;
  found = 0;
  for (int attempt = 0; attempt < 400 && !found; attempt++) begin
    random_bases(rows * $urandom_range(2, 4) + $urandom_range(1, rows), q);
    random_bases($urandom_range(1, 2 * rows), s);
    t = band_new_job(mode, group_log2, score_only, q, s, 0, $urandom_range(2, 160),
                     $urandom_range(1, 64));
    band_reach_of_pass(t.job, 1, lo_min, lo_max);
    t.job.band_lo = lo_min + $urandom_range(0, lo_max - lo_min);
    if (ref_job_invalid(t.job, group_log2)) continue;
    ref_score(t.job, res);
    found = ref_unreached(t.job, res);
  end
  if (!found) fail($sformatf("no unreached case found for mode %0d on %0d rows", mode, rows));
  place_job(t, -1);
  if (t.allowed != 1 << STATUS_UNREACHED)
    fail($sformatf("%s: expected UNREACHED, allowed mask %04h", describe(t), t.allowed));
endtask

// The CIGAR buffer is filled with a pattern first, so that a walk that should not have run
// shows up as a changed word.
task automatic unreached_run(inout tb_job_t t);
  int unsigned pattern;
  for (int k = 0; k < t.cigar_cap; k++) u_mem.poke32(t.cigar_addr + 4 * k, 32'hC1A0_0000 + k);
  band_submit(t);
  wait_all(400000);
  for (int k = 0; k < t.cigar_cap; k++) begin
    pattern = 32'hC1A0_0000 + k;
    if (u_mem.peek32(t.cigar_addr + 4 * k) != pattern) begin
      fail($sformatf("%s: CIGAR word %0d written", describe(t), k));
      break;
    end
  end
endtask

// unreached end cells in both modes, on one and two cores and score-only, then an adaptive and
// a static job on the same cores

task automatic test_band_unreached();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  int unreached_first;
  start(5, 5);
  unreached_first = status_count[STATUS_UNREACHED];

  for (int mode = REF_MODE_GLOBAL; mode <= REF_MODE_SEMI; mode++) begin
    unreached_job(mode, 0, 0, t);
    unreached_run(t);
  end
  unreached_job(REF_MODE_SEMI, 1, 0, t);
  unreached_run(t);
  unreached_job(REF_MODE_GLOBAL, 0, 1, t);
  unreached_run(t);
  if (status_count[STATUS_UNREACHED] - unreached_first != 4)
    fail($sformatf(
         "%0d UNREACHED completions, expected 4", status_count[STATUS_UNREACHED] - unreached_first
         ));

  moving_job(REF_MODE_SEMI, 1, 0, 4 * (PES_PER_CORE << 1), 32, 16, 1, t);
  band_check_case(t, "follow-up case");
  band_submit(t);
  wait_all(400000);
  random_bases(3 * PES_PER_CORE, q);
  s = q;
  t = new_job(REF_MODE_GLOBAL, 1, 0, q, s, -16, 32);
  place_job(t, -1);
  submit(t);
  wait_all(400000);
  wait_idle(3000);
endtask

// last row with a cell of each PE, at the pass offsets and at the descriptor's offset
function automatic bit last_rows_moved(input tb_job_t t, input int offsets[$]);
  int rows;
  int lo;
  int moved_last[];
  int fixed_last[];
  rows = PES_PER_CORE << t.group_log2;
  moved_last = new[rows];
  fixed_last = new[rows];
  for (int i = 0; i < t.job.query.size(); i++) begin
    lo = offsets[i/rows];
    if (ref_max(0, i + lo) <= ref_min(t.job.target.size() - 1, i + lo + t.job.band_width - 1))
      moved_last[i%rows] = i;
    lo = t.job.band_lo;
    if (ref_max(0, i + lo) <= ref_min(t.job.target.size() - 1, i + lo + t.job.band_width - 1))
      fixed_last[i%rows] = i;
  end
  return moved_last != fixed_last;
endfunction

// A drifting pair over four passes and a half with S = 16, W = 64, or 32 at 16 PEs. Where the
// window is cut at an edge, the last row of some PE has a cell at the descriptor's offset and
// none at its pass's offset (local, the band moving right and the window ending at Nq + lo), or
// the reverse (global and semi-global, the offset a quarter band right of the end diagonal).
// Otherwise the target is cut a quarter band past the path's end, or at its end in global
// mode. The pair is drawn again until the schedule at the model's offsets differs from the one
// at the descriptor's offset.
task automatic step_count_job(input int mode, input int group_log2, input int direction,
                              input bit window_edge, output tb_job_t t, output longint expected);
  byte unsigned q[$];
  byte unsigned s[$];
  int offsets[$];
  int no_offsets[$];
  tb_job_t probe;
  tb_job_t fixed;
  ref_result_t probe_result;
  int rows;
  int width;
  int query_len;
  int drift;
  int cut;
  int band_lo;
  longint fixed_expected;
  bit found;
  rows = PES_PER_CORE << group_log2;
  width = ref_min(64, 2 * PES_PER_CORE);
  query_len = 4 * rows + rows / 2;
  drift = direction * ref_min(250, 8000 / rows);
  if (window_edge && mode == REF_MODE_LOCAL) drift /= 2;
  found = 0;
  for (int attempt = 0; attempt < 8 && !found; attempt++) begin
    ref_drifting_pair(query_len, query_len + query_len / 3 + 64, 30, drift, q, s);

    // end of the path in the last row
    probe = band_new_job(REF_MODE_SEMI, group_log2, 1, q, s, -width / 2, width, 16);
    ref_score(probe.job, probe_result);
    if (probe_result.score == REF_NEG_INF) continue;
    if (window_edge && mode == REF_MODE_LOCAL) cut = query_len - width / 2;
    else cut = probe_result.end_col + 1 + (mode == REF_MODE_GLOBAL ? 0 : width / 4);
    while (s.size() > cut) void'(s.pop_back());

    band_lo = -width / 2;
    if (window_edge && mode != REF_MODE_LOCAL) band_lo = int'(s.size()) - query_len + width / 4;
    t = band_new_job(mode, group_log2, mode == REF_MODE_SEMI, q, s, band_lo, width, 16);
    if (!window_edge) t.job.band_lo = band_lo_within_reach(t.job, band_lo);
    place_job(t, -1);
    if (t.allowed == 1 << STATUS_INVALID || t.allowed == 1 << STATUS_UNREACHED) continue;
    ref_pass_offsets(t.job, offsets);
    expected = schedule_active(t, offsets);
    fixed = t;
    fixed.job.band_shift = 0;
    fixed_expected = ref_active_steps(fixed.job, int'(plan_period(t)), no_offsets);
    found = offsets[offsets.size()-1] != t.job.band_lo && expected != fixed_expected &&
        (!window_edge || last_rows_moved(t, offsets));
  end
  if (!found)
    fail($sformatf("%s: no pair found whose schedule moves with the band", describe(t)));
  band_check_case(t, "step count case");
endtask

// PERF_ACTIVE of adaptive jobs, one at a time, against the schedule at the model's offsets

task automatic test_band_step_count();
  tb_job_t t;
  longint unsigned cycles;
  longint unsigned cells;
  longint unsigned active;
  longint expected;
  bit window_edge;
  start(5, 5);
  u_mem.set_fixed_latency(2);
  for (int group_log2 = 0; group_log2 < 2; group_log2++) begin
    for (int mode = 0; mode < 3; mode++) begin
      window_edge = mode != REF_MODE_SEMI || group_log2 == 1;
      step_count_job(mode, group_log2, (mode == REF_MODE_LOCAL || !window_edge) ? 1 : -1,
                     window_edge, t, expected);
      reg_write(REG_PERF_CTRL, 2);
      band_submit(t);
      wait_all(400000);
      wait_idle(3000);
      read_perf(cycles, cells, active);
      $display("%0d-core job, T %0d: PERF_ACTIVE %0d, schedule %0d, PERF_CELLS %0d",
               1 << group_log2, plan_period(t), active, expected, cells);
      check_active(describe(t), active, expected);
      if (cells != ref_computed_cells(t.job))
        fail($sformatf("%s: PERF_CELLS %0d, expected %0d", describe(t), cells,
                       ref_computed_cells(t.job)));
    end
  end
endtask

// the stores' fill comes from the reference model of the traceback code
`ifdef MSW_TB_CODE_MODEL

// Lanes of a one-core job's pointer stream in the traceback code, the model's offsets
// included, or -1 when a block finds the store or its index full. A block needs room for 32
// raw records and three lanes of padding.
function automatic longint band_store_lanes(input tb_job_t t);
  ref_dp_t dp;
  code_geom_t geom;
  code_pack_t pack;
  longint first;
  longint last;
  longint total_lanes;
  longint block_lanes;
  ref_fill(t.job, dp);
  geom = code_geometry(
      PES_PER_CORE,
      int'(plan_period(
          t
      )),
      t.job.band_width,
      t.job.band_lo,
      t.job.query.size(),
      t.job.target.size(),
      0,
      0
  );
  if (ref_step(t.job) > 0) code_set_offsets(geom, dp.pass_lo);
  first = code_first_step(geom);
  last  = code_last_step(geom);
  code_pack_start(pack, first, PES_PER_CORE, t.job.mode);
  for (longint step = first; step <= last; step++)
  code_pack_step(pack, geom, code_dp_row(geom, step, dp.ptr, t.job.band_width));
  code_pack_end(pack);
  total_lanes = longint'(TB_STORE_KIB) * 256;
  block_lanes = (CODE_BLOCK_STEPS * (2 + PES_PER_CORE / 4 + 4 * PES_PER_CORE) + 31) / 32 + 3;
  foreach (pack.index[block])
  if (block >= 2048 || pack.index[block].seg0_lane + block_lanes > total_lanes) return -1;
  return code_end_lane(pack);
endfunction

// One core with a 4,800-base query, 300 passes at 16 PEs. A 16-column band is taken where
// the traceback code fits its pointers in the store, else an 8-column one, and the job must
// complete OK.

task automatic test_band_passes();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  longint lanes;
  start(6, 6);
  ref_drifting_pair(4800, 5100, 20, 20, q, s);
  for (int width = 16; width >= 8; width -= 8) begin
    t = band_new_job(REF_MODE_SEMI, 0, 0, q, s, -width / 2, width, width / 2);
    place_job(t, -1);
    lanes = band_store_lanes(t);
    $display("W %0d: pointer stream of %0d lanes in a store of %0d (-1 is an overflow)", width,
             lanes, TB_STORE_KIB * 256);
    if (lanes >= 0 && lanes < longint'(TB_STORE_KIB) * 256 * 95 / 100) break;
  end
  if (lanes < 0) fail($sformatf("%s: the model's pointers overflow the store", describe(t)));
  band_check_case(t, "long case");
  t.allowed = 1 << STATUS_OK;
  band_submit(t);
  wait_all(2000000);
  wait_idle(3000);
endtask

// Unrelated sequences on one core with a 1,024-column band, whose pointers overflow the store
// in the traceback code, complete TB_OVERFLOW with the exact score and end cell.

task automatic test_band_overflow();
  tb_job_t t;
  byte unsigned q[$];
  byte unsigned s[$];
  start(5, 5);
  random_bases(12 * TB_STORE_KIB, q);
  random_bases(q.size() + 1100, s);
  t = band_new_job(REF_MODE_SEMI, 0, 0, q, s, -512, 1024, 64);
  place_job(t, -1);
  if (band_store_lanes(t) >= 0)
    fail($sformatf("%s: the model's pointers fit the store", describe(t)));
  t.allowed = 1 << STATUS_TB_OVERFLOW;
  band_submit(t);
  wait_all(2000000);
  wait_idle(3000);
endtask

`endif

`MSW_TOP_TEST("band_drift", test_band_drift(0, 2))
`MSW_TOP_TEST("band_drift16", test_band_drift(4, 4))
`MSW_TOP_TEST("band_spill", test_band_spill())
`MSW_TOP_TEST("band_detach", test_band_detach())
`MSW_TOP_TEST("band_reach", test_band_reach())
`MSW_TOP_TEST("band_column0", test_band_column0())
`MSW_TOP_TEST("band_window", test_band_window())
`MSW_TOP_TEST("band_rules", test_band_rules())
`MSW_TOP_TEST("band_invalid", test_band_invalid())
`MSW_TOP_TEST("band_walk", test_band_walk())
`MSW_TOP_TEST("band_retry", test_band_retry())
`MSW_TOP_TEST("band_abort", test_band_abort())
`MSW_TOP_TEST("band_unreached", test_band_unreached())
`MSW_TOP_TEST("band_step_count", test_band_step_count())
`ifdef MSW_TB_CODE_MODEL
`MSW_TOP_TEST("band_passes", test_band_passes())
`MSW_TOP_TEST("band_overflow", test_band_overflow())
`endif
