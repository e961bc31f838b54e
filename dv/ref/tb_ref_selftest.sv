module tb_ref_selftest;
  import msw_ref_pkg::*;

  int errors = 0;
  int checks = 0;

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

    rows = job.query.size();
    cols = job.target.size();
    stride = cols + 1;
    oe = job.gap_open + job.gap_extend;
    hv = new[(rows + 1) * stride];
    ev = new[(rows + 1) * stride];
    fv = new[(rows + 1) * stride];

    for (int r = -1; r < rows; r++) begin
      for (int c = -1; c < cols; c++) begin
        int at;
        at = (r + 1) * stride + (c + 1);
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
        d = sat(longint'(hv[at-stride-1]) +
                job.matrix[((job.query[r] > 4) ? 4 : job.query[r])*5 +
                           ((job.target[c] > 4) ? 4 : job.target[c])]);
        hv[at] = d;
        if (ev[at] > hv[at]) hv[at] = ev[at];
        if (fv[at] > hv[at]) hv[at] = fv[at];
        if (job.mode == 0 && hv[at] < 0) hv[at] = 0;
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
        d = sat(longint'(hv[at-stride-1]) +
                job.matrix[((job.query[i] > 4) ? 4 : job.query[i])*5 +
                           ((job.target[j] > 4) ? 4 : job.target[j])]);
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

  initial begin
    directed_cases();
    validity_cases();
    boundary_cases();
    random_rescore(1000);
    rescore_rejects(200);
    brute_cross_check(1000, 40, 50, 0);
    brute_cross_check(6, 3, 2200, 240);

    if (errors == 0) begin
      $display("TEST ref_selftest PASS (%0d checks)", checks);
    end else begin
      $display("TEST ref_selftest FAIL %0d of %0d checks", errors, checks);
      $fatal(1, "ref_selftest failed");
    end
    $finish;
  end

endmodule
