module tb_ref_selftest;
  import msw_ref_pkg::*;

  int errors = 0;
  int checks = 0;
  int unreachable = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // jobs

  function automatic void default_matrix(output int matrix[25], input int match_score,
                                         input int mismatch_score, input int n_score);
    for (int q = 0; q < 5; q++) begin
      for (int t = 0; t < 5; t++) begin
        if (q == 4 || t == 4) matrix[q*5+t] = n_score;
        else matrix[q*5+t] = (q == t) ? match_score : mismatch_score;
      end
    end
  endfunction

  function automatic void text_to_bases(input string text, output byte unsigned bases[$]);
    bases.delete();
    for (int k = 0; k < text.len(); k++) begin
      case (text[k])
        "A": bases.push_back(0);
        "C": bases.push_back(1);
        "G": bases.push_back(2);
        "T": bases.push_back(3);
        default: bases.push_back(4);
      endcase
    end
  endfunction

  function automatic ref_job_t make_job(input int mode, input string query, input string target,
                                        input int band_lo, input int band_width);
    ref_job_t job;
    job.mode = mode;
    job.gap_open = 3;
    job.gap_extend = 1;
    default_matrix(job.matrix, 2, -3, -1);
    job.band_lo = band_lo;
    job.band_width = band_width;
    text_to_bases(query, job.query);
    text_to_bases(target, job.target);
    return job;
  endfunction

  task automatic expect_result(input string name, input ref_job_t job, input int score,
                               input int query_start, input int query_end, input int target_start,
                               input int target_end, input string cigar);
    ref_result_t res;
    string why;
    checks++;
    ref_align(job, res);
    if (res.score != score || res.query_start != query_start || res.query_end != query_end ||
        res.target_start != target_start || res.target_end != target_end ||
        ref_cigar_string(
            res.cigar
        ) != cigar) begin
      fail($sformatf(
           "%s: expected score %0d q %0d..%0d t %0d..%0d %s, got %s",
           name,
           score,
           query_start,
           query_end,
           target_start,
           target_end,
           cigar,
           ref_result_string(
               res
           )
           ));
    end
    if (!ref_rescore(job, res, why)) fail($sformatf("%s: rescoring failed: %s", name, why));
  endtask

  // independent full-matrix Gotoh, traced back from the values

  function automatic int sat(input longint value);
    if (value > 524287) return 524287;
    if (value < -524287) return -524287;
    return int'(value);
  endfunction

  function automatic int minus(input int a, input int p);
    return (a == -524288) ? a : sat(longint'(a) - p);
  endfunction

  function automatic void brute_align(input ref_job_t job, output ref_result_t res);
    int offsets[$];
    brute_band_align(job, 0, res, offsets);
  endfunction

  function automatic int plus(input int a, input int s);
    return (a == -524288) ? a : sat(longint'(a) + s);
  endfunction

  // With banded set, every row is masked to its pass's band, and each decision row picks the
  // offset two passes on from the full matrix.
  function automatic void brute_band_align(input ref_job_t job, input bit banded,
                                           output ref_result_t res, output int offsets[$]);
    int rows;
    int cols;
    int stride;
    int oe;
    int hv[];
    int ev[];
    int fv[];
    int i;
    int j;
    int best_i;
    int best_j;
    int best;
    int d;
    int state;
    string ops;
    int unsigned words[$];
    int count;
    byte last;
    bit mask[];
    int step;
    int passes;
    int lo;

    rows = job.query.size();
    cols = job.target.size();
    stride = cols + 1;
    oe = job.gap_open + job.gap_extend;
    hv = new[(rows + 1) * stride];
    ev = new[(rows + 1) * stride];
    fv = new[(rows + 1) * stride];
    mask = new[(rows + 1) * stride];
    offsets.delete();
    if (banded) begin
      step   = (job.band_shift > 0) ? ref_min(job.band_shift, job.band_width / 2) : 0;
      passes = (job.pass_rows > 0) ? (rows + job.pass_rows - 1) / job.pass_rows : 1;
      for (int p = 0; p < passes; p++) offsets.push_back(job.band_lo);
    end

    for (int r = -1; r < rows; r++) begin
      for (int c = -1; c < cols; c++) begin
        int at;
        at = (r + 1) * stride + (c + 1);
        if (banded && r >= 0 && c >= 0) begin
          lo = (step > 0) ? offsets[r/job.pass_rows] : job.band_lo;
          if (c - r - lo < 0 || c - r - lo >= job.band_width) begin
            mask[at] = 1;
            hv[at]   = -524288;
            ev[at]   = -524288;
            fv[at]   = -524288;
            continue;
          end
        end
        if (r == -1 || c == -1) begin
          ev[at] = -524288;
          fv[at] = -524288;
          if (r == -1 && c == -1) hv[at] = 0;
          else if (r == -1)
            hv[at] = (job.mode == 1) ? sat(-(job.gap_open + (c + 1) * job.gap_extend)) : 0;
          else hv[at] = (job.mode == 0) ? 0 : sat(-(job.gap_open + (r + 1) * job.gap_extend));
          continue;
        end
        ev[at] = (minus(ev[at-1], job.gap_extend) > minus(hv[at-1], oe)) ?
            minus(ev[at-1], job.gap_extend) : minus(hv[at-1], oe);
        fv[at] = (minus(fv[at-stride], job.gap_extend) > minus(hv[at-stride], oe)) ?
            minus(fv[at-stride], job.gap_extend) : minus(hv[at-stride], oe);
        d = plus(
            hv[at-stride-1],
            job.matrix[((job.query[r]>4)?4 : job.query[r])*5+((job.target[c]>4)?4 : job.target[c])]
        );
        hv[at] = d;
        if (ev[at] > hv[at]) hv[at] = ev[at];
        if (fv[at] > hv[at]) hv[at] = fv[at];
        if (job.mode == 0 && hv[at] < 0) hv[at] = 0;
      end

      // decision for the pass after next
      if (banded && step > 0 && r >= 0 && (r + 1) % job.pass_rows == 0 &&
          r / job.pass_rows <= passes - 3) begin
        int pass;
        int best_h;
        int best_c;
        int next;
        int slack;
        pass   = r / job.pass_rows;
        best_h = -524288;
        best_c = -1;
        for (int c = 0; c < cols; c++) begin
          if (mask[(r+1)*stride+c+1]) continue;
          if (best_c < 0 || hv[(r+1)*stride+c+1] > best_h) begin
            best_h = hv[(r+1)*stride+c+1];
            best_c = c;
          end
        end
        next = offsets[pass+1];
        if (best_c >= 0 && best_h != -524288 && !(job.mode == 0 && best_h == 0))
          next += ref_max(-step, ref_min(step, best_c - r - job.band_width / 2 - next));
        slack = step * (passes - 3 - pass);
        if (job.mode == 1)
          next = ref_max(
              cols - rows - job.band_width + 1 - slack, ref_min(cols - rows + slack, next)
          );
        if (job.mode == 2)
          next = ref_max(2 - rows - job.band_width - slack, ref_min(cols - rows + slack, next));
        offsets[pass+2] = next;
      end
    end

    // best cell
    best   = -524289;
    best_i = -1;
    best_j = -1;
    if (job.mode == 1) begin
      best_i = rows - 1;
      best_j = cols - 1;
      best   = hv[rows*stride+cols];
    end else begin
      for (int r = (job.mode == 2) ? rows - 1 : 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) begin
          if (mask[(r+1)*stride+c+1]) continue;
          if (hv[(r+1)*stride+c+1] > best) begin
            best   = hv[(r+1)*stride+c+1];
            best_i = r;
            best_j = c;
          end
        end
      end
    end

    res.cigar.delete();
    res.end_row = best_i;
    res.end_col = best_j;
    if (job.mode == 0 && best == 0) begin
      res.empty = 1;
      res.score = 0;
      res.query_start = 0;
      res.query_end = 0;
      res.target_start = 0;
      res.target_end = 0;
      return;
    end
    res.empty = 0;
    res.score = best;
    res.query_end = best_i + 1;
    res.target_end = best_j + 1;

    // walk: state 0 H, 1 E, 2 F
    ops = "";
    i = best_i;
    j = best_j;
    state = 0;
    while (1) begin
      int at;
      at = (i + 1) * stride + (j + 1);
      if (state == 0 && (i == -1 || j == -1)) begin
        res.query_start  = i + 1;
        res.target_start = j + 1;
        if (j == -1 && i >= 0 && job.mode != 0) begin
          for (int k = 0; k <= i; k++) ops = {"I", ops};
          res.query_start = 0;
        end
        if (i == -1 && j >= 0 && job.mode == 1) begin
          for (int k = 0; k <= j; k++) ops = {"D", ops};
          res.target_start = 0;
        end
        break;
      end
      if (state == 0) begin
        d = plus(
            hv[at-stride-1],
            job.matrix[((job.query[i]>4)?4 : job.query[i])*5+((job.target[j]>4)?4 : job.target[j])]
        );
        if (job.mode == 0 && hv[at] == 0) begin
          res.query_start  = i + 1;
          res.target_start = j + 1;
          break;
        end else if (d == hv[at]) begin
          ops = {"M", ops};
          i--;
          j--;
        end else if (ev[at] == hv[at]) begin
          state = 1;
        end else begin
          state = 2;
        end
      end else if (state == 1) begin
        ops   = {"D", ops};
        state = (minus(ev[at-1], job.gap_extend) > minus(hv[at-1], oe)) ? 1 : 0;
        j--;
      end else begin
        ops   = {"I", ops};
        state = (minus(fv[at-stride], job.gap_extend) > minus(hv[at-stride], oe)) ? 2 : 0;
        i--;
      end
    end

    if (job.mode == 0) begin
      for (int k = 0; k < res.query_start; k++) ops = {"S", ops};
      for (int k = res.query_end; k < rows; k++) ops = {ops, "S"};
    end

    count = 0;
    last  = 0;
    for (int k = 0; k < ops.len(); k++) begin
      if (count > 0 && ops[k] != last) begin
        res.cigar.push_back((count << 4) | op_code(last));
        count = 0;
      end
      last = ops[k];
      count++;
    end
    if (count > 0) res.cigar.push_back((count << 4) | op_code(last));
  endfunction

  function automatic int op_code(input byte letter);
    case (letter)
      "M": return 0;
      "I": return 1;
      "D": return 2;
      default: return 4;
    endcase
  endfunction

  // random jobs

  function automatic void random_matrix(output int matrix[25]);
    if ($urandom_range(0, 1)) begin
      default_matrix(matrix, $urandom_range(1, 6), -$urandom_range(1, 8), -$urandom_range(0, 2));
    end else begin
      for (int k = 0; k < 25; k++) matrix[k] = $urandom_range(0, 24) - 12;
    end
  endfunction

  function automatic void random_job(input int max_query, input int max_target,
                                     output ref_job_t job);
    int rows;
    int cols;
    do begin
      rows = $urandom_range(1, max_query);
      cols = $urandom_range(1, max_target);
      job.mode = $urandom_range(0, 2);
      job.gap_open = $urandom_range(0, 12);
      job.gap_extend = $urandom_range(0, 4);
      random_matrix(job.matrix);
      job.band_width = $urandom_range(1, 48);
      job.band_lo = $urandom_range(0, rows + cols + 8) - rows - 4;
      ref_random_pair(rows, cols, $urandom_range(0, 150), $urandom_range(0, 80), job.query,
                      job.target);
      if ($urandom_range(0, 9) == 0) job.query[$urandom_range(0, rows-1)] = 4;
    end while (ref_job_invalid(
        job, 0
    ));
  endfunction

  function automatic bit same_result(input ref_result_t a, input ref_result_t b);
    return a.empty == b.empty && a.score == b.score && a.query_start == b.query_start &&
        a.query_end == b.query_end && a.target_start == b.target_start &&
        a.target_end == b.target_end && a.cigar == b.cigar;
  endfunction

  // directed cases

  task automatic directed_cases();
    ref_job_t job;
    string query;
    string target;

    expect_result("local_column_boundary", make_job(0, "CA", "AG", -2, 4), 2, 1, 2, 0, 1, "1S1M");
    expect_result("global_leading_insertion", make_job(1, "ACGT", "CGT", -1, 3), 2, 0, 4, 0, 3,
                  "1I3M");
    expect_result("global_leading_deletion", make_job(1, "CGT", "ACGT", 0, 2), 2, 0, 3, 0, 4,
                  "1D3M");
    expect_result("semi_free_target_ends", make_job(2, "ACG", "TTACGTT", 0, 5), 6, 0, 3, 2, 5,
                  "3M");
    expect_result("local_all_n", make_job(0, "NNNN", "ACGTACGT", -2, 8), 0, 0, 0, 0, 0, "");
    expect_result("local_tie_first_row", make_job(0, "ACTAC", "AC", -4, 8), 4, 0, 2, 0, 2, "2M3S");
    expect_result("global_inner_gap", make_job(1, "AACCGGTT", "AACCTT", -4, 8), 7, 0, 8, 0, 6,
                  "4M2I2M");

    // a 2,099-base leading deletion takes H to the floor, and the final match lifts it
    query  = "A";
    target = "";
    for (int k = 0; k < 2099; k++) target = {target, "C"};
    target = {target, "A"};
    job = make_job(1, query, target, 52, 2048);
    job.gap_open = 255;
    job.gap_extend = 255;
    expect_result("global_saturation_floor", job, -524285, 0, 1, 0, 2100, "2099D1M");

    // the floor also absorbs a mismatch at the end
    job.target[2099] = 2;
    expect_result("global_saturation_mismatch", job, -524287, 0, 1, 0, 2100, "2099D1M");
  endtask

  // descriptor checks

  task automatic validity_cases();
    ref_job_t job;
    job = make_job(1, "ACGT", "CGT", -1, 3);
    check_valid("global end cell in band", job, 0, 1);
    job.band_lo = 0;
    check_valid("global end cell left of band", job, 0, 0);
    job = make_job(2, "ACGT", "ACGT", 4, 4);
    check_valid("semi last row right of window", job, 0, 0);
    job.band_lo = 0;
    check_valid("semi last row in window", job, 0, 1);
    job = make_job(0, "ACGT", "ACGT", -12, 4);
    check_valid("local band left of window", job, 0, 0);
    job = make_job(0, "ACGT", "ACGT", -6, 4);
    check_valid("local one cell", job, 0, 1);
    check_valid("group of 32", job, 5, 0);
    job.mode = 3;
    check_valid("mode 3", job, 0, 0);
    job = make_job(0, "ACGT", "ACGT", 0, 4);
    job.band_width = 2049;
    check_valid("band of 2049", job, 0, 0);
    if (ref_valid(job, 16, 0)) fail("ref_valid accepts an invalid job");
    job.band_width = 16;
    if (!ref_valid(job, 16, 4)) fail("ref_valid refuses 16 cores on 16");
    if (ref_valid(job, 8, 4)) fail("ref_valid accepts 16 cores on 8");
  endtask

  task automatic check_valid(input string name, input ref_job_t job, input int group_log2,
                             input bit valid);
    checks++;
    if (ref_job_invalid(job, group_log2) == valid) fail($sformatf("%s: validity wrong", name));
  endtask

  // boundary values

  task automatic boundary_cases();
    ref_job_t job;
    job = make_job(1, "ACGT", "ACGTA", 0, 8);
    job.gap_open = 5;
    job.gap_extend = 2;
    checks++;
    if (ref_boundary_h(
            job, -1, -1
        ) != 0 || ref_boundary_h(
            job, -1, 0
        ) != -7 || ref_boundary_h(
            job, -1, 4
        ) != -15 || ref_boundary_h(
            job, 3, -1
        ) != -13 || ref_boundary_h(
            job, 4, -1
        ) != -524288 || ref_boundary_h(
            job, 0, 0
        ) != -524288)
      fail("global boundary values");
    job.mode = 2;
    if (ref_boundary_h(job, -1, 3) != 0 || ref_boundary_h(job, 2, -1) != -11)
      fail("semi-global boundary values");
    job.mode = 0;
    if (ref_boundary_h(job, -1, 3) != 0 || ref_boundary_h(job, 2, -1) != 0)
      fail("local boundary values");
  endtask

  // random rescoring and cross-checks

  task automatic random_rescore(input int count);
    ref_job_t job;
    ref_result_t res;
    ref_result_t score_only;
    string why;
    for (int n = 0; n < count; n++) begin
      random_job(60, 90, job);
      ref_align(job, res);
      checks++;
      if (!ref_rescore(job, res, why))
        fail($sformatf(
             "rescore %0d mode %0d lo %0d w %0d: %s (%s)",
             n,
             job.mode,
             job.band_lo,
             job.band_width,
             why,
             ref_result_string(
                 res
             )
             ));
      ref_score(job, score_only);
      if (score_only.score != res.score || score_only.end_row != res.end_row ||
          score_only.end_col != res.end_col || score_only.empty != res.empty)
        fail($sformatf(
             "score-only %0d differs: %s against %s",
             n,
             ref_result_string(
                 score_only
             ),
             ref_result_string(
                 res
             )
             ));
    end
  endtask

  task automatic brute_cross_check(input int count, input int max_query, input int max_target,
                                   input int min_penalty);
    ref_job_t job;
    ref_result_t res;
    ref_result_t expected;
    int rows;
    int cols;
    for (int n = 0; n < count; n++) begin
      rows = $urandom_range(1, max_query);
      cols = $urandom_range(1, max_target);
      job.mode = $urandom_range(0, 2);
      job.gap_open = $urandom_range(min_penalty, min_penalty + 12);
      job.gap_extend = $urandom_range(min_penalty, min_penalty + 4);
      random_matrix(job.matrix);
      job.band_lo = -rows - $urandom_range(0, 3);
      job.band_width = cols - job.band_lo + $urandom_range(0, 3);
      ref_random_pair(rows, cols, $urandom_range(0, 200), $urandom_range(0, 100), job.query,
                      job.target);
      ref_align(job, res);
      brute_align(job, expected);
      checks++;
      if (!same_result(res, expected))
        fail($sformatf(
             "cross-check %0d mode %0d: model %s, unbanded %s",
             n,
             job.mode,
             ref_result_string(
                 res
             ),
             ref_result_string(
                 expected
             )
             ));
    end
  endtask

  // rescoring must refuse a changed score, end or operation
  task automatic rescore_rejects(input int count);
    ref_job_t job;
    ref_result_t res;
    ref_result_t bad;
    string why;
    int k;
    for (int n = 0; n < count; n++) begin
      random_job(40, 60, job);
      ref_align(job, res);
      if (res.empty) continue;
      checks++;
      bad = res;
      bad.score++;
      if (ref_rescore(job, bad, why)) fail($sformatf("rescoring accepts score %0d", bad.score));
      bad = res;
      bad.target_end++;
      if (ref_rescore(job, bad, why)) fail("rescoring accepts a moved target end");
      bad = res;
      k = ((bad.cigar[0] & 15) == REF_OP_S) ? 1 : 0;
      bad.cigar[k] = (bad.cigar[k] & ~32'hF) | (((bad.cigar[k] & 15) + 1) % 3);
      if (ref_rescore(job, bad, why))
        fail($sformatf("rescoring accepts %s", ref_cigar_string(bad.cigar)));
    end
  endtask

  // adaptive band

  // no positions, passed in place of an empty pattern, which the coverage build refuses
  int no_positions[$];

  function automatic string sequence_of(input int length, input byte fill, input int positions[$],
                                        input string letters);
    string text;
    text = "";
    for (int k = 0; k < length; k++) text = {text, " "};
    for (int k = 0; k < length; k++) text.putc(k, fill);
    foreach (positions[k]) text.putc(positions[k], letters[k]);
    return text;
  endfunction

  function automatic ref_job_t band_job(input int mode, input string query, input string target,
                                        input int band_lo, input int band_width,
                                        input int band_shift, input int pass_rows);
    ref_job_t job;
    job = make_job(mode, query, target, band_lo, band_width);
    job.band_shift = band_shift;
    job.pass_rows = pass_rows;
    return job;
  endfunction

  function automatic string offsets_string(input int offsets[$]);
    string text;
    text = "";
    foreach (offsets[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", offsets[k])};
    return text;
  endfunction

  // model against the full-matrix band, offsets and result
  task automatic cross_check_band(input string name, input ref_job_t job);
    ref_result_t res;
    ref_result_t score_only;
    ref_result_t expected;
    int offsets[$];
    int score_offsets[$];
    int brute_offsets[$];
    string why;
    checks++;
    ref_score_band(job, score_only, score_offsets);

    // The specification gives no walk for an end cell of NEG_INF, which a global or semi-global
    // band that leaves the window can reach. Such jobs are counted and not compared.
    if (job.mode != REF_MODE_LOCAL && score_only.score == REF_NEG_INF) begin
      unreachable++;
      return;
    end

    ref_align(job, res);
    ref_pass_offsets(job, offsets);
    brute_band_align(job, 1, expected, brute_offsets);
    if (offsets != brute_offsets || score_offsets != offsets)
      fail($sformatf(
           "%s: offsets %s, score-only %s, full matrix %s",
           name,
           offsets_string(
               offsets
           ),
           offsets_string(
               score_offsets
           ),
           offsets_string(
               brute_offsets
           )
           ));
    if (!same_result(res, expected))
      fail($sformatf(
           "%s: model %s, full matrix %s", name, ref_result_string(res), ref_result_string(expected)
           ));
    if (score_only.score != res.score || score_only.end_row != res.end_row ||
        score_only.end_col != res.end_col)
      fail($sformatf("%s: score-only %s", name, ref_result_string(score_only)));
    if (!ref_rescore(job, res, why)) fail($sformatf("%s: rescoring failed: %s", name, why));
  endtask

  task automatic expect_offsets(input string name, input ref_job_t job, input int expected[$]);
    int offsets[$];
    checks++;
    if (ref_job_invalid(job, 0)) fail($sformatf("%s: job invalid", name));
    ref_pass_offsets(job, offsets);
    if (offsets != expected)
      fail($sformatf(
           "%s: offsets %s, expected %s", name, offsets_string(offsets), offsets_string(expected)));
    cross_check_band(name, job);
  endtask

  // Passes of two rows. The target is N but for the A at the given columns, so the decision
  // row's best cell is that A.
  task automatic band_cases();
    ref_job_t job;
    ref_dp_t dp;
    int offsets[$];
    string query;
    string target;

    query = sequence_of(8, "N", '{1}, "A");
    expect_offsets("right shift", band_job(0, query, sequence_of(16, "N", '{6}, "A"), 0, 8, 3, 2),
                   '{0, 0, 1, 1});
    expect_offsets("right shift capped", band_job(
                   0, query, sequence_of(24, "N", '{15}, "A"), 0, 16, 2, 2), '{0, 0, 2, 2});
    expect_offsets("left shift", band_job(0, query, sequence_of(16, "N", '{3}, "A"), 0, 8, 3, 2),
                   '{0, 0, -2, -2});
    expect_offsets("left shift capped", band_job(
                   0, query, sequence_of(16, "N", '{1}, "A"), 0, 8, 3, 2), '{0, 0, -3, -3});
    expect_offsets("shift above half the band", band_job(
                   0, query, sequence_of(16, "N", '{1}, "A"), 0, 8, 64, 2), '{0, 0, -4, -4});
    expect_offsets("tie to the smallest column", band_job(
                   0, query, sequence_of(16, "N", '{2, 7}, "AA"), 0, 8, 3, 2), '{0, 0, -3, -3});
    expect_offsets("local row of zeros holds", band_job(
                   0, sequence_of(8, "N", no_positions, ""), sequence_of(16, "A", no_positions, ""), 0,
                   8, 3, 2),
                   '{0, 0, 0, 0});

    // semi-global rows left of the window, then the reach interval
    expect_offsets("no computed cell holds", band_job(2, "ACGTTGCA", "ACGTACGT", -8, 4, 2, 2),
                   '{-8, -8, -8, -8});

    // reach interval of 8 by 8 with W 4 and D 2: global [-3, 0], semi-global [-10, 0]
    expect_offsets("global upper reach", band_job(1, "ACGTTGCA", "ACGTACGT", 4, 4, 2, 2),
                   '{4, 4, 2, 0});
    expect_offsets("global lower reach", band_job(1, "ACGTTGCA", "ACGTACGT", -7, 4, 2, 2),
                   '{-7, -7, -5, -3});
    expect_offsets("semi-global upper reach", band_job(2, "ACGTTGCA", "ACGTACGT", 4, 4, 2, 2),
                   '{4, 4, 2, 0});
    expect_offsets("semi-global lower reach", band_job(2, "ACGTTGCA", "ACGTACGT", -14, 4, 2, 2),
                   '{-14, -14, -12, -10});

    // H(32, 0) takes its diagonal from the column -1 boundary below the band above
    query = sequence_of(48, "N", '{15, 32}, "AC");
    target = sequence_of(64, "N", '{0, 3}, "CA");
    job = band_job(0, query, target, -31, 64, 8, 16);
    expect_offsets("local left across column 0", job, '{-31, -31, -39});
    ref_fill(job, dp);
    checks++;
    if (dp.lo[32] != -39 || dp.h[32*64+7] != 2)
      fail($sformatf(
           "local left across column 0: H(32,0) %0d at lo %0d, expected 2 at -39",
           dp.h[32*64+7],
           dp.lo[32]
           ));

    job = band_job(1, "AAAACGTACGTA", "CGTACGTA", -3, 8, 2, 2);
    cross_check_band("global left across column 0", job);
    ref_pass_offsets(job, offsets);
    checks++;
    if (!(offsets[2] < offsets[1] && 4 + offsets[2] <= 0))
      fail($sformatf("global left across column 0: offsets %s", offsets_string(offsets)));
  endtask

  task automatic band_validity_cases();
    ref_job_t job;
    job = band_job(1, "ACGTTGCA", "ACGTACGT", 4, 4, 2, 2);
    check_valid("global lo at the reach limit", job, 0, 1);
    job.band_lo = 5;
    check_valid("global lo above the reach", job, 0, 0);
    job.band_lo = -8;
    check_valid("global lo below the reach", job, 0, 0);
    job.band_lo = 4;
    job.band_shift = 0;
    check_valid("global static band off the end cell", job, 0, 0);
    job = band_job(2, "ACGTTGCA", "ACGTACGT", -14, 4, 2, 2);
    check_valid("semi-global lo at the reach limit", job, 0, 1);
    job.band_lo = -15;
    check_valid("semi-global lo below the reach", job, 0, 0);
    job.band_lo = 5;
    check_valid("semi-global lo above the reach", job, 0, 0);
    job = band_job(1, "ACGT", "ACGT", 2, 4, 2, 2);
    check_valid("global two passes keep the static interval", job, 0, 0);
    job = band_job(0, "ACGT", "ACGT", 0, 4, 64, 2);
    check_valid("shift of 64", job, 0, 1);
    job.band_shift = 65;
    check_valid("shift of 65", job, 0, 0);
    job = band_job(0, "ACGTACGT", "ACGTACGT", 40, 4, 2, 2);
    check_valid("local static band outside the window", job, 0, 0);
  endtask

  function automatic void random_band_job(input int max_query, input int max_target,
                                          output ref_job_t job);
    int rows;
    int cols;
    do begin
      rows = $urandom_range(1, max_query);
      cols = $urandom_range(1, max_target);
      job.mode = $urandom_range(0, 2);
      job.gap_open = $urandom_range(0, 12);
      job.gap_extend = $urandom_range(0, 4);
      random_matrix(job.matrix);
      job.band_width = $urandom_range(2, 24);
      job.band_lo = $urandom_range(0, rows + cols + 8) - rows - 4;
      job.band_shift = $urandom_range(1, 12);
      job.pass_rows = $urandom_range(1, 6);
      if ($urandom_range(0, 1))
        ref_drifting_pair(rows, cols, $urandom_range(0, 100), $urandom_range(0, 400) - 200,
                          job.query, job.target);
      else
        ref_random_pair(rows, cols, $urandom_range(0, 150), $urandom_range(0, 80), job.query,
                        job.target);
    end while (ref_job_invalid(
        job, 0
    ));
  endfunction

  task automatic random_band_cross_check(input int count);
    ref_job_t job;
    for (int n = 0; n < count; n++) begin
      random_band_job(40, 50, job);
      cross_check_band($sformatf(
                       "band %0d mode %0d lo %0d w %0d s %0d rows %0d",
                       n,
                       job.mode,
                       job.band_lo,
                       job.band_width,
                       job.band_shift,
                       job.pass_rows
                       ), job);
    end
  endtask

  // pairs that drift by more than half the band need the adaptive band
  task automatic drifting_pairs(input int count);
    ref_job_t job;
    ref_job_t static_job;
    ref_result_t adaptive;
    ref_result_t fixed;
    string why;
    int drift;
    for (int n = 0; n < count; n++) begin
      job.mode = (n % 2 == 0) ? REF_MODE_LOCAL : REF_MODE_SEMI;
      job.gap_open = 4;
      job.gap_extend = 2;
      default_matrix(job.matrix, 2, -4, -1);
      drift = (n % 4 < 2) ? 150 : -150;
      ref_drifting_pair(200, 280, 30, drift, job.query, job.target);
      job.band_width = 16;
      job.band_lo = -8;
      job.band_shift = 4;
      job.pass_rows = 8;
      static_job = job;
      static_job.band_shift = 0;
      ref_align(job, adaptive);
      ref_align(static_job, fixed);
      checks++;
      if (adaptive.score <= fixed.score)
        fail($sformatf("drifting pair %0d: adaptive %0d, static %0d", n, adaptive.score, fixed.score
             ));
      if (!ref_rescore(job, adaptive, why))
        fail($sformatf("drifting pair %0d: rescoring failed: %s", n, why));
      cross_check_band($sformatf("drifting pair %0d", n), job);
    end
  endtask

  // schedule spans against every cell's own step
  function automatic longint brute_active_steps(input ref_job_t job, input int period,
                                                input int offsets[$]);
    longint first[];
    longint last[];
    longint step;
    longint total;
    int lo;
    first = new[job.pass_rows];
    last  = new[job.pass_rows];
    foreach (first[r]) first[r] = -1;
    for (int i = 0; i < job.query.size(); i++) begin
      lo = (job.band_shift > 0) ? offsets[i/job.pass_rows] : job.band_lo;
      for (int j = 0; j < job.target.size(); j++) begin
        if (!ref_computed_at(job, lo, i, j)) continue;
        step = longint'(i / job.pass_rows) * period + 2 * (i % job.pass_rows) + j - i - lo;
        if (first[i%job.pass_rows] < 0 || step < first[i%job.pass_rows])
          first[i%job.pass_rows] = step;
        if (step > last[i%job.pass_rows]) last[i%job.pass_rows] = step;
      end
    end
    total = 0;
    foreach (first[r]) if (first[r] >= 0) total += last[r] - first[r] + 1;
    return total;
  endfunction

  task automatic active_steps_cases(input int count);
    ref_job_t job;
    int offsets[$];
    int period;
    longint seen;
    longint expected;

    // PE 0 runs steps 0 to 6 over two passes and PE 1 steps 2 and 3
    job = band_job(REF_MODE_LOCAL, "ACG", "ACGT", 0, 2, 0, 2);
    checks++;
    seen = ref_active_steps(job, 5, offsets);
    if (seen != 9) fail($sformatf("two-pass static job: %0d active steps, expected 9", seen));

    for (int n = 0; n < count; n++) begin
      random_band_job(40, 50, job);
      if (n % 4 == 0) job.band_shift = 0;
      offsets.delete();
      if (ref_step(job) > 0) ref_pass_offsets(job, offsets);
      period = ref_max(job.band_width, 2 * job.pass_rows + $urandom_range(0, 20));
      checks++;
      seen = ref_active_steps(job, period, offsets);
      expected = brute_active_steps(job, period, offsets);
      if (seen != expected)
        fail($sformatf(
             "active steps %0d: mode %0d lo %0d w %0d s %0d rows %0d T %0d offsets %s: %0d, cells %0d",
             n, job.mode, job.band_lo, job.band_width, job.band_shift, job.pass_rows, period,
             offsets_string(offsets), seen, expected));
    end
  endtask

  // z-drop

  function automatic ref_job_t zdrop_job(input int mode, input string query, input string target,
                                         input int band_lo, input int band_width, input int zdrop);
    ref_job_t job;
    job = make_job(mode, query, target, band_lo, band_width);
    job.gap_open = 4;
    job.gap_extend = 1;
    default_matrix(job.matrix, 2, -4, -1);
    job.zdrop = zdrop;
    return job;
  endfunction

  // one row of H values from column first_col on, or a row without a computed cell
  task automatic zdrop_offer(input ref_job_t job, inout ref_zdrop_t z, input int i,
                             input int first_col, input int h[$], input bit computed = 1);
    ref_row_t row;
    row.h = new[h.size()];
    row.e = new[h.size()];
    row.f = new[h.size()];
    row.ptr = new[h.size()];
    row.computed = new[h.size()];
    foreach (h[m]) begin
      row.h[m] = h[m];
      row.e[m] = REF_NEG_INF;
      row.f[m] = REF_NEG_INF;
      row.computed[m] = computed;
    end
    ref_zdrop_offer(job, i, first_col - i, row, z);
  endtask

  task automatic expect_zdrop(input string name, input ref_zdrop_t z, input bit dropped,
                              input int drop_row, input int score, input int row, input int col);
    checks++;
    if (z.dropped != dropped || (dropped && z.drop_row != drop_row) || !z.best.found ||
        z.best.score != score || z.best.row != row || z.best.col != col)
      fail($sformatf(
           "%s: expected %s%0d at (%0d,%0d), got %s%0d at (%0d,%0d)",
           name,
           dropped ? $sformatf(
               "drop at row %0d, B ", drop_row
           ) : "no drop, B ",
           score,
           row,
           col,
           z.dropped ? $sformatf(
               "drop at row %0d, B ", z.drop_row
           ) : "no drop, B ",
           z.best.score,
           z.best.row,
           z.best.col
           ));
  endtask

  // the rule on rows given by hand, Z = 5 and e = 1 unless said
  task automatic zdrop_rule_cases();
    ref_job_t   job;
    ref_zdrop_t z;
    job = zdrop_job(0, "A", "A", 0, 1, 5);

    ref_zdrop_start(z);
    zdrop_offer(job, z, 0, 0, '{10});
    zdrop_offer(job, z, 1, 1, '{3});
    expect_zdrop("drop in the first row after B", z, 1, 1, 10, 0, 0);
    zdrop_offer(job, z, 2, 2, '{100});
    expect_zdrop("no row after the drop row counts", z, 1, 1, 10, 0, 0);

    // the tie stays off B, and row 2 is measured from diagonal 0: 10 - 4 - 0 > 5
    ref_zdrop_start(z);
    zdrop_offer(job, z, 0, 0, '{10});
    zdrop_offer(job, z, 1, 2, '{10});
    expect_zdrop("tie with B", z, 0, 0, 10, 0, 0);
    zdrop_offer(job, z, 2, 2, '{4});
    expect_zdrop("drop measured from B after a tie", z, 1, 2, 10, 0, 0);

    // 10 - 5 is not above 5, 10 - 4 is
    ref_zdrop_start(z);
    zdrop_offer(job, z, 0, 0, '{10});
    zdrop_offer(job, z, 1, 0, '{REF_NEG_INF, REF_NEG_INF, REF_NEG_INF});
    zdrop_offer(job, z, 2, 1, '{0, 0, 0}, 0);
    zdrop_offer(job, z, 3, 3, '{5});
    expect_zdrop("NEG_INF and empty rows skipped", z, 0, 0, 10, 0, 0);
    zdrop_offer(job, z, 4, 4, '{4});
    expect_zdrop("drop after skipped rows", z, 1, 4, 10, 0, 0);

    // B is set by the first row that is not skipped, whatever its score
    ref_zdrop_start(z);
    zdrop_offer(job, z, 0, 0, '{0, 0}, 0);
    zdrop_offer(job, z, 1, 0, '{REF_NEG_INF});
    zdrop_offer(job, z, 2, 2, '{-20});
    expect_zdrop("first row not skipped sets B", z, 0, 0, -20, 2, 2);
    zdrop_offer(job, z, 3, 3, '{-30});
    expect_zdrop("drop below a negative B", z, 1, 3, -20, 2, 2);

    // row 1 replaces B at diagonal 4, and 6 - 0 - 4 does not drop row 2; row 3 ties within
    // itself and keeps column 3, from which 7 - 1 - 0 drops row 4
    ref_zdrop_start(z);
    zdrop_offer(job, z, 0, 0, '{5});
    zdrop_offer(job, z, 1, 5, '{6});
    zdrop_offer(job, z, 2, 2, '{0});
    expect_zdrop("distance keeps a row", z, 0, 0, 6, 1, 5);
    zdrop_offer(job, z, 3, 3, '{7, 0, 0, 0, 0, 7});
    expect_zdrop("row best tie to the smallest column", z, 0, 0, 7, 3, 3);
    zdrop_offer(job, z, 4, 4, '{1});
    expect_zdrop("drop from the row best", z, 1, 4, 7, 3, 3);

    // e = 255 and Z = 65535 against a difference of 1,000,000 outside the score range:
    // 255 * 4000 keeps row 1, 255 * 3000 drops row 2 on the other side of B
    job.gap_extend = 255;
    job.zdrop = 65535;
    ref_zdrop_start(z);
    zdrop_offer(job, z, 0, 0, '{500000});
    zdrop_offer(job, z, 1, 4001, '{-500000});
    expect_zdrop("large e times distance", z, 0, 0, 500000, 0, 0);
    zdrop_offer(job, z, 2, -2998, '{-500000});
    expect_zdrop("large e times negative distance", z, 1, 2, 500000, 0, 0);
  endtask

  task automatic expect_zdrop_result(input string name, input ref_job_t job, input bit dropped,
                                     input int drop_row, input int score, input int query_start,
                                     input int query_end, input int target_start,
                                     input int target_end, input string cigar);
    ref_result_t res;
    ref_result_t score_only;
    string why;
    checks++;
    ref_align(job, res);
    if (res.dropped != dropped || res.drop_row != drop_row || res.score != score ||
        res.query_start != query_start || res.query_end != query_end ||
        res.target_start != target_start || res.target_end != target_end ||
        ref_cigar_string(
            res.cigar
        ) != cigar)
      fail($sformatf(
           "%s: expected %s score %0d q %0d..%0d t %0d..%0d %s, got %s%s",
           name,
           dropped ? $sformatf(
               "drop at row %0d,", drop_row
           ) : "no drop,",
           score,
           query_start,
           query_end,
           target_start,
           target_end,
           cigar,
           res.dropped ? $sformatf(
               "drop at row %0d, ", res.drop_row
           ) : "no drop, ",
           ref_result_string(
               res
           )
           ));
    if (!ref_rescore(job, res, why)) fail($sformatf("%s: rescoring failed: %s", name, why));
    ref_score(job, score_only);
    if (score_only.dropped != res.dropped || score_only.drop_row != res.drop_row ||
        score_only.score != res.score || score_only.end_row != res.end_row ||
        score_only.end_col != res.end_col)
      fail($sformatf("%s: score-only %s", name, ref_result_string(score_only)));
  endtask

  // a job with Z above 0 that never drops completes as with Z = 0
  task automatic expect_zdrop_same(input string name, input ref_job_t job);
    ref_result_t res;
    ref_result_t plain;
    ref_job_t plain_job;
    plain_job = job;
    plain_job.zdrop = 0;
    ref_align(job, res);
    ref_align(plain_job, plain);
    checks++;
    if (res.dropped || res.drop_row != 0 || !same_result(
            res, plain
        ) || res.end_row != plain.end_row || res.end_col != plain.end_col)
      fail($sformatf(
           "%s: %s%s, with Z = 0 %s",
           name,
           res.dropped ? "dropped, " : "",
           ref_result_string(
               res
           ),
           ref_result_string(
               plain
           )
           ));
  endtask

  task automatic zdrop_job_cases();
    ref_job_t job;
    ref_result_t res;
    ref_result_t plain;
    int lo_min;
    int lo_max;
    bit found;

    // Rows 0 to 5 score 2 to 12 on diagonal 0, row 6 keeps B at 12 - 8 = 4, and row 7 drops at
    // 12 - 4 = 8. The walk runs from (5, 5), and the four query bases after row 5 are clipped.
    job = zdrop_job(REF_MODE_SEMI, "ACGTACGGGG", "ACGTACTTTT", -1, 3, 6);
    expect_zdrop_result("semi-global drop", job, 1, 7, 12, 0, 6, 0, 6, "6M4S");
    job.mode = REF_MODE_GLOBAL;
    expect_zdrop_result("global drop", job, 1, 7, 12, 0, 6, 0, 6, "6M4S");
    job.mode = REF_MODE_LOCAL;
    expect_zdrop_result("local drop", job, 1, 7, 12, 0, 6, 0, 6, "6M4S");
    job.zdrop = 100;
    expect_zdrop_same("local without a drop at Z = 100", job);
    job.mode  = REF_MODE_SEMI;
    job.zdrop = 100;
    expect_zdrop_same("semi-global without a drop at Z = 100", job);
    job.mode = REF_MODE_GLOBAL;
    expect_zdrop_same("global without a drop at Z = 100", job);

    // a global end cell that no row best holds: 4M then a deletion to column 4
    job = zdrop_job(REF_MODE_GLOBAL, "ACGT", "ACGTA", -1, 4, 0);
    expect_zdrop_result("global ACGT against ACGTA, Z = 0", job, 0, 0, 3, 0, 4, 0, 5, "4M1D");
    job.zdrop = 1;
    expect_zdrop_result("global ACGT against ACGTA, Z = 1", job, 0, 0, 3, 0, 4, 0, 5, "4M1D");
    job.zdrop = 65535;
    expect_zdrop_same("global ACGT against ACGTA, Z = 65535", job);

    // an adaptive global job whose end cell is NEG_INF stays UNREACHED when it never drops
    found = 0;
    for (int attempt = 0; attempt < 400 && !found; attempt++) begin
      job = zdrop_job(REF_MODE_GLOBAL, "A", "A", 0, 1, 0);
      ref_random_pair($urandom_range(11, 30), $urandom_range(1, 12), 100, 40, job.query,
                      job.target);
      job.band_width = $urandom_range(2, 24);
      job.band_shift = $urandom_range(1, 12);
      job.pass_rows  = $urandom_range(2, 5);
      ref_reach(job, ref_step(job), ref_passes(job), ref_min(1, ref_passes(job) - 1), lo_min,
                lo_max);
      job.band_lo = lo_min + $urandom_range(0, lo_max - lo_min);
      if (ref_job_invalid(job, 0)) continue;
      ref_align(job, plain);
      found = ref_unreached(job, plain);
    end
    checks++;
    if (!found) fail("no unreached global job found");
    job.zdrop = 65535;
    ref_align(job, res);
    if (res.dropped || !ref_unreached(job, res) || res.cigar.size() != 0)
      fail($sformatf("unreached global job with Z = 65535: %s", ref_result_string(res)));
    expect_zdrop_same("unreached global job with Z = 65535", job);
  endtask

  // passes run and TB_OVERFLOW from the smallest row with a lost block
  task automatic zdrop_pass_cases();
    ref_job_t job;
    ref_result_t res;
    job = zdrop_job(REF_MODE_LOCAL, "A", "A", 0, 1, 1);
    job.query.delete();
    for (int k = 0; k < 1024; k++) job.query.push_back(0);
    job.pass_rows = 64;
    res.end_row = 100;
    res.empty = 0;
    res.score = 1;

    checks++;
    res.dropped = 0;
    if (ref_zdrop_passes(job, res) != 16) fail("passes without a drop");
    res.dropped  = 1;
    res.drop_row = 150;
    if (ref_zdrop_passes(job, res) != 4) fail("passes after a drop in pass 2");
    res.drop_row = 14 * 64;
    if (ref_zdrop_passes(job, res) != 16) fail("passes after a drop in pass 14");
    res.drop_row = 1023;
    if (ref_zdrop_passes(job, res) != 16) fail("passes after a drop in the last pass");
    job.pass_rows = 1024;
    res.drop_row  = 150;
    if (ref_zdrop_passes(job, res) != 1) fail("passes of a one-pass job");

    checks++;
    res.dropped = 1;
    if (ref_zdrop_tb_overflow(job, res, 100) != 1) fail("lost block at row i_B");
    if (ref_zdrop_tb_overflow(job, res, 101) != 0) fail("lost block after row i_B");
    if (ref_zdrop_tb_overflow(job, res, -1) != 0) fail("no lost block, dropped");
    res.dropped = 0;
    if (ref_zdrop_tb_overflow(job, res, 1000) != 1) fail("lost block without a drop");
    if (ref_zdrop_tb_overflow(job, res, -1) != 0) fail("no lost block");

    // the drop example on two rows per pass runs passes 0 to 4 of 5, and on one row per pass
    // passes 0 to 8 of 10 with the cells of rows 0 to 8
    job = zdrop_job(REF_MODE_SEMI, "ACGTACGGGG", "ACGTACTTTT", -1, 3, 6);
    job.pass_rows = 2;
    ref_align(job, res);
    checks++;
    if (ref_zdrop_passes(job, res) != 5) fail("drop example on two rows per pass");
    job.pass_rows = 1;
    if (ref_zdrop_passes(job, res) != 9 || ref_zdrop_cells(job, res) != 26)
      fail($sformatf(
           "drop example on one row per pass: %0d passes, %0d cells",
           ref_zdrop_passes(
               job, res
           ),
           ref_zdrop_cells(
               job, res
           )
           ));
  endtask


  // Random jobs with small thresholds. A dropped job's B must be the first largest H of the rows
  // before the drop row, whose own best must fail the test against it; a job that does not drop
  // must match Z = 0.
  task automatic zdrop_random(input int count);
    ref_job_t job;
    ref_job_t plain_job;
    ref_result_t res;
    ref_result_t plain;
    ref_result_t score_only;
    ref_dp_t dp;
    ref_best_t best;
    string why;
    int lo;
    int row_score;
    int row_col;
    int drops;
    drops = 0;
    for (int n = 0; n < count; n++) begin
      if (n % 2 == 0) random_job(40, 50, job);
      else random_band_job(40, 50, job);
      job.zdrop = $urandom_range(1, 30);
      ref_align(job, res);
      ref_score(job, score_only);
      checks++;
      if (!ref_unreached(job, res) && !ref_rescore(job, res, why))
        fail($sformatf("z-drop %0d: rescoring failed: %s (%s)", n, why, ref_result_string(res)));
      if (score_only.dropped != res.dropped || score_only.drop_row != res.drop_row ||
          score_only.score != res.score || score_only.end_row != res.end_row ||
          score_only.end_col != res.end_col)
        fail($sformatf(
             "z-drop %0d: score-only %s against %s",
             n,
             ref_result_string(
                 score_only
             ),
             ref_result_string(
                 res
             )
             ));
      if (!res.dropped) begin
        plain_job = job;
        plain_job.zdrop = 0;
        ref_align(plain_job, plain);
        if (!same_result(res, plain))
          fail($sformatf(
               "z-drop %0d: no drop, but %s against %s with Z = 0",
               n,
               ref_result_string(
                   res
               ),
               ref_result_string(
                   plain
               )
               ));
        continue;
      end
      drops++;
      ref_fill(job, dp);
      best.found = 0;
      for (int i = 0; i < res.drop_row; i++) begin
        lo = ref_dp_lo(job, dp, i);
        for (int m = 0; m < dp.width; m++) begin
          if (!dp.computed[i*dp.width+m] || dp.h[i*dp.width+m] == REF_NEG_INF) continue;
          if (!best.found || dp.h[i*dp.width+m] > best.score) begin
            best.found = 1;
            best.score = dp.h[i*dp.width+m];
            best.row   = i;
            best.col   = i + lo + m;
          end
        end
      end
      lo = ref_dp_lo(job, dp, res.drop_row);
      row_score = REF_NEG_INF;
      row_col = 0;
      for (int m = dp.width - 1; m >= 0; m--) begin
        if (dp.computed[res.drop_row*dp.width+m] && dp.h[res.drop_row*dp.width+m] >= row_score) begin
          row_score = dp.h[res.drop_row*dp.width+m];
          row_col   = res.drop_row + lo + m;
        end
      end
      if (!best.found || best.score != res.score || best.row != res.end_row ||
          best.col != res.end_col || row_score > best.score || row_score == REF_NEG_INF ||
          !ref_zdrop_test(
              job.zdrop, job.gap_extend, best, row_score, res.drop_row, row_col
          ))
        fail($sformatf(
             "z-drop %0d: drop at row %0d does not follow from the matrix (%s)",
             n,
             res.drop_row,
             ref_result_string(
                 res
             )
             ));
    end
    $display("%0d of %0d random z-drop jobs dropped", drops, count);
    checks++;
    if (drops < count / 10)
      fail($sformatf("z-drop: only %0d of %0d random jobs dropped", drops, count));
  endtask

  initial begin
    band_cases();
    band_validity_cases();
    random_band_cross_check(600);
    drifting_pairs(16);
    active_steps_cases(400);
    directed_cases();
    validity_cases();
    boundary_cases();
    random_rescore(1000);
    rescore_rejects(200);
    brute_cross_check(1000, 40, 50, 0);
    brute_cross_check(6, 3, 2200, 240);
    zdrop_rule_cases();
    zdrop_job_cases();
    zdrop_pass_cases();
    zdrop_random(600);

    $display("%0d adaptive jobs ended at NEG_INF and were not compared", unreachable);
    if (errors == 0) begin
      $display("TEST ref_selftest PASS (%0d checks)", checks);
    end else begin
      $display("TEST ref_selftest FAIL %0d of %0d checks", errors, checks);
      $fatal(1, "ref_selftest failed");
    end
    $finish;
  end

endmodule
