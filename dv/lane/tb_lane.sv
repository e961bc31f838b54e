module tb_lane;
  import msw_pkg::*;
  import msw_ref_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  lane_harness #(
      .PES(16)
  ) u_lane16 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lane_harness #(
      .PES(64)
  ) u_lane64 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  lane_harness #(
      .PES(32)
  ) u_lane32 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  int    pes;
  int    stall;
  int    jobs;
  int    total_errors;
  string test;

  function automatic ref_job_t make_job(input int mode, input int query_len, input int target_len,
                                        input int band_lo, input int band_width);
    ref_job_t job;
    job.mode = mode;
    job.gap_open = $urandom_range(0, 12);
    job.gap_extend = $urandom_range(0, 4);
    for (int q = 0; q < 5; q++) begin
      for (int t = 0; t < 5; t++) begin
        job.matrix[q*5+t] = (q == 4 || t == 4) ?
            -1 : ((q == t) ? $urandom_range(1, 6) : -$urandom_range(1, 8));
      end
    end
    job.band_lo = band_lo;
    job.band_width = band_width;
    ref_random_pair(query_len, target_len, 80, 30, job.query, job.target);
    return job;
  endfunction

  task automatic run(input ref_job_t job, input string name, input bit late_start = 0);
    if (pes == 64) begin
      u_lane64.run_job(job, stall, name, late_start);
      total_errors += u_lane64.errors;
    end else if (pes == 32) begin
      u_lane32.run_job(job, stall, name, late_start);
      total_errors += u_lane32.errors;
    end else begin
      u_lane16.run_job(job, stall, name, late_start);
      total_errors += u_lane16.errors;
    end
    jobs++;
  endtask

  task automatic random_jobs(input int count);
    ref_job_t job;
    int query_len;
    int target_len;
    int band_width;
    int band_lo;
    for (int n = 0; n < count; n++) begin
      query_len  = $urandom_range(1, 5 * pes);
      target_len = query_len + $urandom_range(0, 40) - 20;
      if (target_len < 1) target_len = 1;
      band_width = $urandom_range(2, 96);
      band_lo = (target_len - query_len) - int'($urandom_range(0, band_width - 1));
      if ($urandom_range(0, 3) == 0) band_lo = -int'($urandom_range(0, 40));
      job = make_job(n % 3, query_len, target_len, band_lo, band_width);
      if (!ref_valid(job, 1, 0)) begin
        n--;
        continue;
      end
      run(job, $sformatf("random %0d", n));
    end
  endtask

  task automatic directed_jobs();
    ref_job_t job;

    // optimum below row 0 in column 0, leading insertion and deletion
    for (int mode = 0; mode < 3; mode++) begin
      job = make_job(mode, 40, 40, -6, 20);
      job.query = {0, 1, 2, 3, 0, 1, 2, 3};
      job.target = {2, 3, 0, 1, 2, 3};
      job.band_lo = -4;
      job.band_width = 10;
      run(job, $sformatf("leading insertion mode %0d", mode));
      job.query = {2, 3};
      job.target = {0, 1, 2, 3, 0};
      job.band_lo = -1;
      job.band_width = 6;
      run(job, $sformatf("leading deletion mode %0d", mode));
    end
    job = make_job(0, 2, 2, -2, 4);
    job.query = {1, 0};
    job.target = {0, 2};
    run(job, "local start in column 0");

    // optimum on the band edge, band partly and wholly outside the window
    job = make_job(0, 60, 60, 5, 3);
    job.target = job.query;
    run(job, "optimum on the band edge");
    job = make_job(0, 50, 30, -70, 40);
    run(job, "band left of the window at the top");
    job = make_job(0, 50, 30, 25, 40);
    run(job, "band right of the window");
    job = make_job(1, 30, 30, -1, 2);
    job.target = job.query;
    run(job, "band width 2");
    job = make_job(2, 3 * pes + 5, 300, -20, 2048);
    run(job, "band width 2048");
    job = make_job(1, 2 * pes + 1, 2 * pes + 1, -4, 9);
    run(job, "partial last pass");

    // scores at the saturation floor across a pass wrap
    job = make_job(1, 3 * pes, 3 * pes, -8, 17);
    job.gap_open = 255;
    job.gap_extend = 255;
    for (int k = 0; k < 25; k++) job.matrix[k] = -32;
    job.target = job.query;
    run(job, "global at the floor");
    job = make_job(1, 2 * pes + 3, 2 * pes + 8, 0, 12);
    job.gap_open = 255;
    job.gap_extend = 255;
    for (int k = 0; k < 25; k++) job.matrix[k] = -32;
    run(job, "global at the floor, window wider");

    // row -1 reaches the floor near column 2055, so the last passes run at the floor
    job = make_job(1, 2 * pes + 8, 2 * pes + 2068, 2068 - 2047, 2048);
    job.gap_open = 255;
    job.gap_extend = 255;
    for (int k = 0; k < 25; k++) job.matrix[k] = -32;
    run(job, "global at the floor, long window");

    // N bases
    job = make_job(0, 50, 50, -10, 30);
    foreach (job.query[k]) job.query[k] = 4;
    run(job, "all-N query local");
    job = make_job(1, 40, 44, 0, 12);
    foreach (job.query[k]) job.query[k] = 4 + (k % 12);
    foreach (job.target[k]) job.target[k] = 4 + (k % 12);
    run(job, "N codes everywhere");
  endtask

  // band reaching column 0 only from row first_row on, the schedule starting just before it
  task automatic late_start_jobs();
    ref_job_t job;
    int band_lo;
    for (int first_row = 2; first_row < pes / 2; first_row += 3) begin
      for (int band_width = 3; band_width <= 40; band_width += 37 - band_width / 2) begin
        band_lo = 1 - band_width - first_row;
        for (int mode = 0; mode < 3; mode++) begin
          job = make_job(
              mode,
              2 * pes + first_row,
              2 * pes + first_row + band_lo + band_width / 2,
              band_lo,
              band_width
          );
          if (!ref_valid(job, 1, 0)) begin
            $display("lane: late start row %0d band %0d mode %0d rejected by the model", first_row,
                     band_width, mode);
            total_errors++;
            continue;
          end
          run(job, $sformatf("late start row %0d band %0d mode %0d", first_row, band_width, mode),
              1);
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("pes=%d", pes)) pes = 16;
    if (!$value$plusargs("stall=%d", stall)) stall = 300;
    total_errors = 0;
    jobs = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    case (test)
      "random": random_jobs(pes == 64 ? 8 : 24);
      "directed": directed_jobs();
      "late_start": late_start_jobs();
      default: begin
        $display("TEST lane_%s FAIL unknown test", test);
        $fatal(1);
      end
    endcase

    if (total_errors == 0) begin
      $display("TEST lane_%s%s PASS", test, (pes == 16) ? "" : $sformatf("_%0d", pes));
    end else begin
      $display("TEST lane_%s%s FAIL %0d mismatches in %0d jobs", test, (pes == 16) ? "" : $sformatf
               ("_%0d", pes), total_errors, jobs);
      $error("lane test failed");
    end
    $finish;
  end

endmodule
