  string test_name = "one_core";
  string report_name;
  int    failures = 0;
  int    jobs_run = 0;
  epoch_t epoch = '0;

  // moves and walking cycles, summed over the cores
  longint run_cycles = 0;
  longint run_moves = 0;

  for (genvar c = 0; c < CORES; c++) begin : gen_rate
    always @(posedge clk) begin
      if (gen_core[c].u_walk.u_path.phase != 2'd0 && gen_core[c].u_walk.u_path.phase != 2'd1) begin
        run_cycles++;
        if (gen_core[c].u_walk.u_path.op_valid) run_moves++;
      end
    end
  end

  task automatic fail(input string why);
    failures++;
    $error("job %0d: %s", jobs_run, why);
  endtask

  function automatic void set_matrix(ref ref_job_t j);
    j.gap_open = 4;
    j.gap_extend = 2;
    for (int q = 0; q < 5; q++) begin
      for (int t = 0; t < 5; t++) begin
        j.matrix[q*5+t] = (q == 4 || t == 4) ? -1 : (q == t) ? 2 : -4;
      end
    end
  endfunction

  // random pair with 5% substitutions and 1% indels around the band's middle
  task automatic make_job(input int mode, input int query_len, input int flank, input int width);
    byte unsigned query[$];
    byte unsigned target[$];
    job = '{default: 0};
    job.mode = mode;
    set_matrix(job);
    ref_random_pair(query_len, query_len + flank, 50, 10, query, target);
    job.query = query;
    job.target = target;
    job.band_width = width;
    if (mode == REF_MODE_GLOBAL) job.band_lo = target.size() - query.size() - width / 2;
    else job.band_lo = -(width / 2) + $urandom_range(0, flank);
  endtask

  // one job through the stores and walkers of a group
  task automatic run_job(input int group_log2, input bit expect_overflow = 0);
    int rows_per_pass;
    int last;
    int unsigned got[$];
    core_evt_t done;
    bit seen;
    int timeout;

    jobs_run++;
    group_cores = 1 << group_log2;
    rows_per_pass = group_cores * PES;
    period = (job.band_width > 2 * rows_per_pass + wrap_margin(group_log2)) ?
        job.band_width : 2 * rows_per_pass + wrap_margin(group_log2);
    passes = (job.query.size() + rows_per_pass - 1) / rows_per_pass;
    ref_fill(job, dp);
    ref_best(job, dp, expected);
    ref_walk(job, dp, expected);

    epoch = epoch + 1'b1;
    for (int c = 0; c < CORES; c++) begin
      ctx[c] = '0;
      ctx[c].mode = mode_e'(job.mode);
      ctx[c].band_lo = band_lo_t'(job.band_lo);
      ctx[c].band_width = band_width_t'(job.band_width);
      ctx[c].query_len = qlen_t'(job.query.size());
      ctx[c].target_len = tlen_t'(job.target.size());
      ctx[c].group_log2 = 3'(group_log2);
      ctx[c].first_core = '0;
      ctx[c].group_pos = core_id_t'(c);
      ctx[c].slot = '0;
      ctx[c].epoch = epoch;
      ctx[c].period = period_t'(period);
      ctx[c].passes = pass_t'(passes);
    end
    ring_base = REGION_CIGAR;
    ring_words = group_cores * SLOT_WORDS - REGION_CIGAR;
    draining = 0;
    drained_words.delete();
    staging_mem.delete();

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    drive_done = '0;
    for (int c = 0; c < group_cores; c++) drive_go[c] = 1'b1;
    wait ((drive_done & ((1 << group_cores) - 1)) == (1 << group_cores) - 1);
    drive_go = '0;
    repeat (40) @(posedge clk);

    if (|tb_overflow[CORES-1:0] != expect_overflow) begin
      fail($sformatf("overflow flag %b, expected %0d", tb_overflow, expect_overflow));
      return;
    end
    if (expect_overflow) return;

    // walk start to the group's last core
    last = group_cores - 1;
    walk_start <= '{
        slot: '0,
        epoch: epoch,
        score: score_t'(expected.score),
        end_row: qlen_t'(expected.end_row),
        end_col: tlen_t'(expected.end_col)
    };
    walk_start_valid[last] <= 1'b1;
    draining = 1;
    @(posedge clk);
    walk_start_valid <= '0;

    seen = 0;
    timeout = 0;
    while (!seen && timeout < 200000) begin
      @(posedge clk);
      timeout++;
      for (int c = 0; c < CORES; c++) begin
        if (evt_valid[c]) begin
          if (seen) fail("second core event");
          seen = 1;
          done = evt[c];
        end
      end
    end
    if (!seen) begin
      fail("no walk event");
      return;
    end
    if (done.kind != CORE_EVT_WALK_DONE) begin
      fail($sformatf("event kind %0d", done.kind));
      return;
    end

    if (expected.empty) begin
      if (done.cigar_words != 0 || done.query_start != 0 || done.target_start != 0 ||
          done.query_end != 0 || done.target_end != 0 || done.score != 0)
        fail("empty local result carries values");
      return;
    end

    if (int'(done.query_start) != expected.query_start || int'(done.target_start) != expected.target_start ||
        int'(done.query_end) != expected.query_end || int'(done.target_end) != expected.target_end ||
        int'($signed(done.score)) != expected.score)
      fail($sformatf("coordinates q %0d..%0d t %0d..%0d score %0d, expected %s", done.query_start,
                     done.query_end, done.target_start, done.target_end, $signed(done.score),
                     ref_result_string(expected)));

    if (int'(done.cigar_words) != expected.cigar.size())
      fail($sformatf("%0d CIGAR words, expected %0d", done.cigar_words, expected.cigar.size()));

    timeout = 0;
    while (drained_words.size() < int'(done.cigar_words) && timeout < 10000) begin
      @(posedge clk);
      timeout++;
    end
    for (int w = drained_words.size() - 1; w >= 0; w--) got.push_back(drained_words[w]);
    if (got != expected.cigar)
      fail($sformatf("CIGAR %s, expected %s", ref_cigar_string(got), ref_cigar_string(expected.cigar)));
  endtask

  task automatic random_jobs(input int group_log2, input int count);
    for (int n = 0; n < count; n++) begin
      int mode;
      mode = n % 3;
      make_job(mode, $urandom_range(20, 50 * (1 << group_log2)), $urandom_range(0, 30),
               $urandom_range(8, 96));
      run_job(group_log2);
    end
  endtask

  // identical sequences, so the path is one diagonal run through every block and pass
  task automatic rate_job(input int group_log2, input int query_len, input int width);
    byte unsigned query[$];
    byte unsigned target[$];
    longint cycles_before;
    longint moves_before;
    real rate;
    job = '{default: 0};
    job.mode = REF_MODE_GLOBAL;
    set_matrix(job);
    ref_random_pair(query_len, query_len, 0, 0, query, target);
    job.query = query;
    job.target = query;
    job.band_width = width;
    job.band_lo = -(width / 2);
    cycles_before = run_cycles;
    moves_before = run_moves;
    run_job(group_log2);
    rate = real'(run_moves - moves_before) / real'(run_cycles - cycles_before);
    $display("diagonal run of %0d moves at %.3f moves a cycle", run_moves - moves_before, rate);
    if (rate < 1.0) fail($sformatf("%.3f moves a cycle on a diagonal run", rate));
  endtask

  initial begin
    int count;
    start = 1'b0;
    abort = 1'b0;
    walk_start_valid = '0;
    walk_start = '0;
    drive_go = '0;
    for (int c = 0; c < CORES; c++) ctx[c] = '0;
    ring_words = SLOT_WORDS - REGION_CIGAR;
    ring_base = REGION_CIGAR;
    void'($value$plusargs("test=%s", test_name));
    report_name = {"walk_", test_name};
    void'($value$plusargs("name=%s", report_name));
    count = 12;
    void'($value$plusargs("jobs=%d", count));
    void'($value$plusargs("stall=%d", stall_percent));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "one_core": random_jobs(0, count);
      "group2": random_jobs(1, count);
      "group4": random_jobs(2, count);
      "rate": begin
        rate_job(0, 600, 32);
        rate_job(0, 600, 200);
      end
      default: fail({"unknown test ", test_name});
    endcase

    if (failures == 0) $display("TEST %s PASS", report_name);
    else $display("TEST %s FAIL %0d of %0d jobs", report_name, failures, jobs_run);
    $display("walk rate %0d moves in %0d cycles, %0d flits of which %0d handoffs", run_moves, run_cycles,
             flits_sent, handoffs_sent);
    $finish;
  end

  // debug trace
  bit trace_path = 0;
  initial trace_path = $test$plusargs("trace");
  for (genvar c = 0; c < CORES; c++) begin : gen_trace
    always @(posedge clk) begin
      if (trace_path) begin
        if (gen_core[c].u_walk.u_path.start)
          $display("%0t core %0d path start row %0d col %0d step %0d pe %0d", $time, c,
                   gen_core[c].u_walk.u_path.start_row, gen_core[c].u_walk.u_path.start_col,
                   gen_core[c].u_walk.u_path.start_step, gen_core[c].u_walk.u_path.start_pe);
        if (gen_core[c].u_walk.u_path.phase != 2'd0)
          $display("%0t core %0d at (%0d,%0d) s %0d k %0d st %0d ptr %h next %h adv %b stall %b hit %b need %b first %0d blocks %0d rel1 %0d",
                   $time, c, gen_core[c].u_walk.u_path.row, gen_core[c].u_walk.u_path.col,
                   gen_core[c].u_walk.u_path.step, gen_core[c].u_walk.u_path.pe,
                   gen_core[c].u_walk.u_path.state, gen_core[c].u_walk.u_path.cur_ptr,
                   gen_core[c].u_walk.u_path.next_ptr, gen_core[c].u_walk.u_path.advance,
                   gen_core[c].u_walk.u_path.lookup_stall, gen_core[c].u_walk.u_path.look_hit,
                   gen_core[c].u_walk.u_path.needed, gen_core[c].u_walk.u_path.first_step, gen_core[c].u_walk.u_path.blocks, gen_core[c].u_walk.u_path.gen_cell[1].rel);
      end
    end
  end

  bit trace_fetch = 0;
  initial trace_fetch = $test$plusargs("fetch");
  always @(posedge clk) begin
    if (trace_fetch && gen_core[0].u_walk.u_path.phase == 2'd2)
      $display("%0t s %0d k %0d adv %b req %b hit %b want %b %0d %0d %0d rd %0d buf %0d:%0d %0d:%0d %0d:%0d %0d:%0d lb %0d %0d %0d",
               $time, gen_core[0].u_walk.u_path.step - gen_core[0].u_walk.u_path.first_step,
               gen_core[0].u_walk.u_path.pe, gen_core[0].u_walk.u_path.advance,
               gen_core[0].u_walk.u_path.required & gen_core[0].u_walk.u_path.needed,
               gen_core[0].u_walk.u_path.look_hit, gen_core[0].u_walk.want_valid,
               gen_core[0].u_walk.want_block[0], gen_core[0].u_walk.want_block[1],
               gen_core[0].u_walk.want_block[2], gen_core[0].u_walk.u_fetch.read_state,
               gen_core[0].u_walk.u_fetch.buf_state[0], gen_core[0].u_walk.u_fetch.buf_block[0],
               gen_core[0].u_walk.u_fetch.buf_state[1], gen_core[0].u_walk.u_fetch.buf_block[1],
               gen_core[0].u_walk.u_fetch.buf_state[2], gen_core[0].u_walk.u_fetch.buf_block[2],
               gen_core[0].u_walk.u_fetch.buf_state[3], gen_core[0].u_walk.u_fetch.buf_block[3],
               gen_core[0].u_walk.look_block[2], gen_core[0].u_walk.look_block[4],
               gen_core[0].u_walk.look_block[5]);
  end
