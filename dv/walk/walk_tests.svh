  bit trace_path = 0;
  bit restart_at_once = 0;
  int walk_start_delay = 40;
  bit rate_threshold = 1;
  bit lane_flip = 0;
  bit lane_flip_poisons = 0;
  int flip_lane;
  int short_blocks = 0;
  int demand_evictions = 0;
  int pe0_left = 0;
  int pe0_up = 0;
  int pe0_full = 0;
  int abort_after = 0;
  int ras_corrected = 0;
  int ras_uncorrected = 0;
  int flip_target;
  int flip_column;
  int flip_address;
  int flip_index;
  event flip_now;
  logic [CORES-1:0] walkers_busy;
  int flip_bits = 0;
  bit inject_stale = 0;
  int store_writes = 0;
  int ring_waits = 0;
  logic [CORES-1:0] ring_full;
  bit score_only = 0;
  string test_name = "one_core";
  string report_name;
  int    failures = 0;
  int    jobs_run = 0;
  epoch_t epoch = '0;

  // moves and walking cycles, summed over the cores
  longint run_cycles = 0;
  longint run_moves = 0;

  longint stall_missing = 0;
  longint stall_unwritten = 0;
  longint stall_stage = 0;
  longint rows_decoded = 0;
  longint segments_decoded = 0;

  // The walk's signals are read through clocking blocks, which sample them before the edge
  // that updates them. Read in an always block on that edge, they were taken before the edge
  // in one simulator and after it in the other.
  for (genvar c = 0; c < CORES; c++) begin : gen_rate
    clocking walk_cb @(posedge clk);
      input phase = gen_core[c].u_walk.u_path.phase;
      input moved = gen_core[c].u_walk.u_path.op_valid;
      input stage_ready = gen_core[c].u_walk.u_path.op_ready;
      input blocked = gen_core[c].u_walk.u_path.blocked;
      input unwritten = gen_core[c].u_walk.u_fetch.u_table.want_resident[0];
      input rows = gen_core[c].u_walk.u_fetch.row_valid;
      input segments = gen_core[c].u_walk.u_fetch.seg_done;
    endclocking

    always @(walk_cb) begin
      if (walk_cb.phase == 3'd2) begin
        run_cycles++;
        if (walk_cb.moved) run_moves++;
        else if (!walk_cb.stage_ready) stall_stage++;
        else if (walk_cb.blocked) begin
          if (walk_cb.unwritten) stall_unwritten++;
          else stall_missing++;
        end
        for (int d = 0; d < 3; d++) begin
          if (walk_cb.rows[d]) rows_decoded++;
          if (walk_cb.segments[d]) segments_decoded++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gen_core[0].u_walk.u_fetch.alloc && gen_core[0].u_walk.u_fetch.target_demand &&
        !gen_core[0].u_walk.u_fetch.free_valid[gen_core[0].u_walk.u_fetch.issue_decoder])
      demand_evictions++;
    if (gen_core[0].u_walk.u_path.op_valid && gen_core[0].u_walk.u_path.here_pe == 0) begin
      if (gen_core[0].u_walk.u_path.op == RUN_D) pe0_left++;
      if (gen_core[0].u_walk.u_path.op == RUN_I) pe0_up++;
      if (gen_core[0].u_walk.u_path.op != RUN_M && &gen_core[0].u_walk.u_fetch.u_table.valid) pe0_full++;
    end
  end

  // cycles from a walk start or handoff taken to the path's first move, summed over the cores
  longint first_move_cycles[2] = '{0, 0};
  longint first_move_count[2] = '{0, 0};
  int     first_move_max[2] = '{0, 0};

  for (genvar c = 0; c < CORES; c++) begin : gen_first_move
    int  waited = -1;
    bit  handoff;

    clocking start_cb @(posedge clk);
      input phase = gen_core[c].u_walk.phase;
      input from_handoff = gen_core[c].u_walk.from_handoff;
      input moved = gen_core[c].u_walk.u_path.op_valid;
    endclocking

    always @(start_cb) begin
      if (start_cb.phase == 4'd3) begin
        waited  = 0;
        handoff = start_cb.from_handoff;
      end else if (waited >= 0) begin
        waited++;
        if (start_cb.moved) begin
          first_move_cycles[handoff] += waited;
          first_move_count[handoff]++;
          if (waited > first_move_max[handoff]) first_move_max[handoff] = waited;
          waited = -1;
        end else if (start_cb.phase <= 4'd2) begin
          waited = -1;
        end
      end
    end
  end

  task automatic finish_test();
    foreach (first_move_count[kind]) begin
      if (first_move_count[kind] != 0)
        $display("first move %0d cycles after a %s on average, at most %0d, over %0d", 
                 first_move_cycles[kind] / first_move_count[kind], kind ? "handoff" : "walk start",
                 first_move_max[kind], first_move_count[kind]);
    end
    if (failures == 0) $display("TEST %s PASS", report_name);
    else $display("TEST %s FAIL %0d of %0d jobs", report_name, failures, jobs_run);
    $display("walk rate %0d moves in %0d cycles, %0d flits of which %0d handoffs", run_moves, run_cycles,
             flits_sent, handoffs_sent);
    $finish;
  endtask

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
  task automatic make_job(input int mode, input int query_len, input int flank, input int width,
                          input int indel_permille = 10);
    byte unsigned query[$];
    byte unsigned target[$];
    job = blank_job;
    job.mode = mode;
    set_matrix(job);
    ref_random_pair(query_len, query_len + flank, 50, indel_permille, query, target);
    job.query = query;
    job.target = target;
    job.band_width = width;
    if (mode == REF_MODE_GLOBAL) job.band_lo = target.size() - query.size() - width / 2;
    else job.band_lo = -(width / 2) + $urandom_range(0, flank);
  endtask

  // dropped jobs whose lost row lay before, at and after their end cell's row
  int lost_outcomes[3];

  // geometry of a job and its expected result, and after a drop the passes that run
  task automatic plan_job(input int group_log2);
    int rows_per_pass;
    group_cores = 1 << group_log2;
    rows_per_pass = group_cores * PES;
    period = (job.band_width > 2 * rows_per_pass + wrap_margin(group_log2) + band_step) ?
        job.band_width : 2 * rows_per_pass + wrap_margin(group_log2) + band_step;
    passes = (job.query.size() + rows_per_pass - 1) / rows_per_pass;
    passes_run = passes;
    // a uniform stream is checked only for its overflow, so the reference is not filled
    if (uniform_steps == 0 && !crafted) begin
      ref_fill(job, dp);
      if (job.zdrop > 0) begin
        job.pass_rows = rows_per_pass;
        ref_zdrop_align(job, expected);
        passes_run = ref_zdrop_passes(job, expected);
      end else begin
        ref_best(job, dp, expected);
        ref_walk(job, dp, expected);
      end
    end
  endtask

  // smallest row of each step of core c in the store's derived active set, from step 0 to the
  // last one driven, 65535 for none
  function automatic void stream_rows(input int c, output int rows[$]);
    int rows_per_pass;
    logic [PES*PTR_W-1:0] word;
    logic [PES-1:0] mask;
    rows_per_pass = group_cores * PES;
    rows.delete();
    for (int s = 0; s <= last_step(); s++) begin
      int smallest;
      smallest = 65535;
      step_word(c, s, word, mask, 1);
      for (int k = PES - 1; k >= 0; k--) begin
        int row;
        if (!mask[k]) continue;
        row = ((s - 2 * k) / period) * rows_per_pass + c * PES + k;
        if (row < smallest) smallest = row;
      end
      rows.push_back(smallest);
    end
  endfunction

  // first step that core c stores, the driver's first step with a cell
  function automatic int stream_first(input int rows[$]);
    foreach (rows[s]) if (rows[s] != 65535) return s;
    return rows.size() - 1;
  endfunction

  // smallest row from block b of core c's stream on
  function automatic int lost_from(input int rows[$], input int block);
    int smallest;
    smallest = 65535;
    for (int s = stream_first(rows) + BLOCK_STEPS * block; s < rows.size(); s++)
      if (rows[s] < smallest) smallest = rows[s];
    return smallest;
  endfunction

  // each core's lost row against the stream, and the group's smallest
  task automatic check_lost_rows(output int group_lost);
    group_lost = 65535;
    for (int c = 0; c < CORES; c++) begin
      int want;
      want = 65535;
      if (c < group_cores && tb_overflow[c]) begin
        int rows[$];
        stream_rows(c, rows);
        want = lost_from(rows, int'(blocks_written[c]));
      end
      if (int'(lost_row[c]) != want)
        fail($sformatf("core %0d lost row %0d after %0d blocks, expected %0d", c, lost_row[c],
                       blocks_written[c], want));
      if (want < group_lost) group_lost = want;
    end
  endtask

  // one job through the stores and walkers of a group
  task automatic run_job(input int group_log2, input bit expect_overflow = 0);
    int last;
    int unsigned got[$];
    core_evt_t done;
    bit seen;
    int timeout;
    int group_lost;

    jobs_run++;
    plan_job(group_log2);

    epoch = epoch + 1'b1;
    for (int c = 0; c < CORES; c++) begin
      ctx[c] = '0;
      ctx[c].mode = mode_e'(job.mode);
      ctx[c].band_lo = band_lo_t'(crafted ? pass_lo[0] : job.band_lo);
      ctx[c].band_step = band_shift_t'(band_step);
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
      ctx[c].score_only = score_only;
      ctx[c].zdrop = zdrop_t'(job.zdrop);
    end
    ring_base = REGION_CIGAR;
    ring_words = group_cores * SLOT_WORDS - REGION_CIGAR;
    draining = 0;
    drained_words.delete();
    staging_mem.delete();

    // a core takes a new job only once its walker has settled, as the scheduler waits for busy
    @(posedge clk);
    while (walker_busy != '0) @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    // the store derives each step's active PEs from the context, which it takes some cycles to set up
    repeat (ACTIVE_SETUP + 2) @(posedge clk);
    if (inject_stale) push_stale();
    for (int c = 0; c < CORES; c++) driven_step[c] = -1;
    announced = 0;
    announcing = crafted;
    drive_done = '0;
    for (int c = 0; c < group_cores; c++) drive_go[c] = 1'b1;
    wait ((drive_done & ((1 << group_cores) - 1)) == (1 << group_cores) - 1);
    drive_go = '0;
    announcing = 0;
    // the top level can send the walk start before the store has written its stream
    repeat (walk_start_delay) @(posedge clk);

    check_lost_rows(group_lost);
    if (|tb_overflow[CORES-1:0] != expect_overflow) begin
      fail($sformatf("overflow flag %b, expected %0d", tb_overflow, expect_overflow));
      return;
    end
    if (score_only) begin
      if (gen_core[0].u_store.info_blocks != 0 || store_writes != 0)
        fail("score-only job wrote the store");
      return;
    end
    // a dropped job walks when every lost block lies after its end cell's row
    if (expect_overflow && !(expected.dropped && group_lost > expected.end_row)) begin
      if (expected.dropped) lost_outcomes[group_lost == expected.end_row ? 1 : 0]++;
      return;
    end
    if (expect_overflow) lost_outcomes[2]++;
    if (flip_bits > 0 && !expected.empty) corrupt_end_block(flip_bits);
    if (lane_flip) begin
      int bit_index;
      bit_index = $urandom_range(0, 37);
      flip(0, flip_lane % STORE_LANES, flip_lane / STORE_LANES, bit_index);
      flip(0, flip_lane % STORE_LANES, flip_lane / STORE_LANES, bit_index + 1);
      ras_corrected = 0;
      ras_uncorrected = 0;
    end

    // walk start to the group's last core
    last = group_cores - 1;
    walk_start <= '{
        slot: '0,
        epoch: epoch,
        score: score_t'(expected.score),
        end_row: qlen_t'(expected.end_row),
        end_col: tlen_t'(expected.end_col),
        dropped: expected.dropped
    };
    walk_start_valid[last] <= 1'b1;
    draining = 1;
    @(posedge clk);
    walk_start_valid <= '0;

    if (abort_after > 0) begin
      repeat (abort_after) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      if (restart_at_once) return;
      repeat (200) @(posedge clk);
      if (walkers_busy != 0) fail($sformatf("walkers %b not idle after the abort", walkers_busy));
    end

    seen = 0;
    timeout = 0;
    while (!seen && timeout < 50000 && abort_after == 0) begin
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
    if (abort_after > 0) begin
      if (seen) fail("event after an abort");
      return;
    end
    if (!seen) begin
      // a hung walk would hang every later job too, so the test ends here
      fail("no walk event");
      finish_test();
      return;
    end
    if (lane_flip) begin
      if (ras_uncorrected == 0) fail($sformatf("lane %0d with a double-bit error was never read", flip_lane));
      if (lane_flip_poisons) begin
        if (done.kind != CORE_EVT_ERROR || !done.poisoned) fail("an error in a used segment did not poison the walk");
        return;
      end
      if (done.kind != CORE_EVT_WALK_DONE) fail($sformatf("an error in lane %0d of an unused segment ended the walk", flip_lane));
    end
    if (flip_bits > 1 && !expected.empty) begin
      if (done.kind != CORE_EVT_ERROR || !done.poisoned) fail("uncorrectable store word did not poison the walk");
      if (ras_uncorrected == 0) fail("no uncorrectable error reported");
      return;
    end
    if (flip_bits == 1 && !expected.empty && ras_corrected == 0) fail("no corrected error reported");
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

  // bit flips in the end cell's block and in its index entry, which every walk reads

  for (genvar c = 0; c < CORES; c++) begin : gen_room
    assign ring_full[c] = gen_core[c].u_walk.u_stage.fifo_out_valid && !gen_core[c].u_walk.u_stage.room;
  end

  always @(posedge clk) if (|ring_full) ring_waits <= ring_waits + 1;

  always @(posedge clk) begin
    if (start) store_writes <= 0;
    else if (gen_core[0].u_store.store_write) store_writes <= store_writes + 1;
  end

  // flits of an old epoch or another slot reach every core of a running job and are dropped
  task automatic push_stale();
    for (int c = 0; c < CORES; c++) begin
      flit_entry_t entry;
      entry.due = cycle;
      entry.hdr = '{ftype: FLIT_HANDOFF, vc: 1'b0, dest: core_id_t'(c), slot: '0, epoch: epoch - 1'b1};
      entry.payload = '1;
      ring_queue[c].push_back(entry);
      entry.hdr = '{ftype: FLIT_WALK_START, vc: 1'b0, dest: core_id_t'(c), slot: 4'd1, epoch: epoch};
      ring_queue[c].push_back(entry);
    end
  endtask

  for (genvar c = 0; c < CORES; c++) begin : gen_busy
    assign walkers_busy[c] = (gen_core[c].u_walk.phase != 0);
  end

  always @(posedge clk) begin
    for (int c = 0; c < CORES; c++) begin
      if (ras[c].valid && ras[c].kind == RAS_CORRECTED) ras_corrected++;
      if (ras[c].valid && ras[c].kind == RAS_UNCORRECTED) ras_uncorrected++;
      if (ras[c].valid && trace_path) $display("%0t ras core %0d kind %0d source %0d info %0d", $time, c, ras[c].kind, ras[c].source, ras[c].info);
    end
  end

  for (genvar column = 0; column < STORE_LANES; column++) begin : gen_flip
    always @(flip_now) begin
      if (flip_target == 0 && flip_column == column)
        gen_core[0].u_store.u_store.gen_macros.gen_row[0].gen_col[column].u_macro.flip_bit(flip_address, flip_index);
    end
  end

  always @(flip_now) begin
    if (flip_target == 1)
      gen_core[0].u_store.u_index.gen_macros.gen_row[0].gen_col[0].u_macro.flip_bit(flip_address, flip_index);
  end

  task automatic flip(input int target, input int column, input int address, input int index);
    flip_target = target;
    flip_column = column;
    flip_address = address;
    flip_index = index;
    ->flip_now;
    #1;
  endtask

  // store lane of the first record of the segment that holds the end cell, which every walk reads
  function automatic int end_segment_lane();
    int rows_per_pass;
    int step;
    int offset;
    int part;
    logic [38:0] entry;
    rows_per_pass = group_cores * PES;
    step = (expected.end_row / rows_per_pass) * period + 2 * (expected.end_row % PES) +
        (expected.end_col - expected.end_row - job.band_lo) - int'(gen_core[0].u_store.info_first_step);
    offset = step % BLOCK_STEPS;
    part = (offset >= SEG2_FIRST) ? 2 : (offset >= SEG1_FIRST) ? 1 : 0;
    entry = gen_core[0].u_store.u_index.gen_macros.gen_row[0].gen_col[0].u_macro.mem[step/BLOCK_STEPS];
    return int'(entry[14:0]) + ((part == 1) ? int'(entry[22:15]) : (part == 2) ? int'(entry[30:23]) : 0);
  endfunction

  task automatic corrupt_end_block(input int bits);
    int lane;
    int first_bit;
    lane = end_segment_lane();
    first_bit = $urandom_range(0, 37);
    // three: a double-bit error in the end block's index entry only
    if (bits == 3) begin
      flip(1, 0, end_block(), first_bit);
      flip(1, 0, end_block(), first_bit + 1);
      ras_corrected = 0;
      ras_uncorrected = 0;
      return;
    end
    flip(0, lane % STORE_LANES, lane / STORE_LANES, first_bit);
    if (trace_path) $display("flip lane %0d bit %0d", lane, first_bit);
    if (bits > 1) flip(0, lane % STORE_LANES, lane / STORE_LANES, first_bit + 1);
    if (bits == 1) flip(1, 0, end_block(), $urandom_range(0, 38));
    ras_corrected = 0;
    ras_uncorrected = 0;
  endtask

  function automatic int end_block();
    int rows_per_pass;
    rows_per_pass = group_cores * PES;
    return ((expected.end_row / rows_per_pass) * period + 2 * (expected.end_row % PES) +
            (expected.end_col - expected.end_row - job.band_lo) -
            int'(gen_core[0].u_store.info_first_step)) / BLOCK_STEPS;
  endfunction

  // A pair that aligns up to keep_rows and whose query is random after it, so a threshold of a few
  // gap extensions drops the job soon after, or with keep_rows past the query not at all.
  task automatic make_drop_job(input int mode, input int query_len, input int width,
                               input int keep_rows);
    make_job(mode, query_len, $urandom_range(0, width / 4), width, 0);
    for (int i = keep_rows; i < query_len; i++) job.query[i] = byte'($urandom_range(0, 3));
    job.zdrop = $urandom_range(3, 30);
  endtask

  // walks of jobs with Z above 0 by mode, that did not and that did drop
  int drops_seen[3][2];

  // A band wider than the period's rows makes the period the band, so the PEs that wrap into the
  // pass after the last one that runs still count as active in the store.
  task automatic drop_job(input int group_log2, input int mode, input bit wide = 0);
    int rows;
    rows = $urandom_range(40, 60 * (1 << group_log2));
    make_drop_job(mode, rows, wide ? $urandom_range(100, 160) : $urandom_range(12, 64),
                  $urandom_range(rows / 4, rows + 10));
    run_job(group_log2);
    drops_seen[mode][expected.dropped]++;
  endtask

  // Blocks from lose_block[c] on find core c's store full. The forced packer check stands in for
  // a full store, which these short jobs never reach, so a test can put each core's loss where it
  // wants it relative to the end cell. lost_outcomes counts dropped jobs whose lost row lay before,
  // at and after their end cell's row.
  int lose_block[CORES];
  bit lose_forced = 0;

  for (genvar c = 0; c < CORES; c++) begin : gen_lose
    initial begin
      lose_block[c] = -1;
      wait (lose_forced);
      force gen_core[c].u_store.u_pack.full = lose_block[c] >= 0 &&
          gen_core[c].u_store.u_pack.slot == '0 &&
          int'(gen_core[c].u_store.u_pack.block) >= lose_block[c];
    end
  end

  // A dropped job whose stream loses blocks on one or more cores: where = 0 puts the group's lost
  // row before the end cell's row, 1 on it and 2 after it, and the last finds more than one core
  // losing blocks in a group. Returns 0 when the job did not drop or no block fits the case.
  task automatic lost_job(input int group_log2, input int mode, input int where, output bit ran);
    int rows;
    int end_row;
    int choices[$];
    ran = 0;
    rows = $urandom_range(60, 80 * (1 << group_log2));
    make_drop_job(mode, rows, $urandom_range(12, 48), $urandom_range(rows / 3, rows - 20));
    plan_job(group_log2);
    if (!expected.dropped) return;
    end_row = expected.end_row;

    // blocks of every core, as core * 4096 + block, whose loss gives the case
    for (int c = 0; c < group_cores; c++) begin
      int stream[$];
      int blocks;
      stream_rows(c, stream);
      blocks = (int'(stream.size()) - stream_first(stream) + BLOCK_STEPS - 1) / BLOCK_STEPS;
      for (int b = 0; b < blocks; b++) begin
        int lost;
        lost = lost_from(stream, b);
        if (lost == 65535) continue;
        if ((where == 0 && lost < end_row) || (where == 1 && lost == end_row) ||
            (where == 2 && lost > end_row))
          choices.push_back(c * 4096 + b);
      end
    end
    if (choices.size() == 0) return;

    for (int c = 0; c < CORES; c++) lose_block[c] = -1;
    begin
      int pick;
      pick = choices[$urandom_range(0, choices.size() - 1)];
      lose_block[pick/4096] = pick % 4096;
      // after the end cell every core can lose blocks, each from a block past it
      if (where == 2) begin
        foreach (choices[n]) begin
          if (lose_block[choices[n]/4096] < 0 || $urandom_range(0, 3) == 0)
            lose_block[choices[n]/4096] = choices[n] % 4096;
        end
      end
    end
    ran = 1;
    run_job(group_log2, 1);
    for (int c = 0; c < CORES; c++) lose_block[c] = -1;
  endtask

  // Dropped jobs whose end cell B keeps its source only because it can be the running best of a
  // job with Z above 0. Kind 0: B has a diagonal source and an E extension bit, with an E
  // extension to its right and an E source below right, and the path runs diagonally to row 0.
  // Kind 1: B lies on row 0 with an F source from the boundary row. Kind 2: B lies in column 0
  // with an E source from the boundary column. No neighbour keeps B's source by another rule.
  task automatic keep_job(input int mode, input int kind);
    int query_len;
    int width;
    int i;
    int j;
    int end_row;
    int end_col;
    ref_dp_t band_dp;

    query_len = $urandom_range(2 * PES, 4 * PES);
    width = $urandom_range(16, 40);
    job = blank_job;
    job.mode = mode;
    set_matrix(job);
    for (int n = 0; n < query_len; n++) job.query.push_back(byte'($urandom_range(0, 3)));
    for (int n = 0; n < query_len + width; n++) job.target.push_back(byte'($urandom_range(0, 3)));
    job.band_width = width;
    job.zdrop = $urandom_range(1, 50);
    if (kind == 0) begin
      job.band_lo = int'(job.target.size()) - query_len - width / 2;
      do end_row = $urandom_range(PES, query_len - 3); while (end_row % PES == PES - 1);
      // B and the cell to its right lie inside the target, below column Nt - 1
      end_col = end_row + job.band_lo + $urandom_range(1, width / 2 + 1);
    end else if (kind == 1) begin
      job.band_lo = -$urandom_range(0, width / 2);
      end_row = 0;
      end_col = $urandom_range(0, width / 2 - 2);
    end else begin
      do end_row = $urandom_range(1, query_len - 3); while (end_row % PES == PES - 1);
      end_col = 0;
      job.band_lo = -end_row - $urandom_range(0, width - 3);
    end
    plan_job(0);
    pass_lo.delete();
    for (int p = 0; p <= passes; p++) pass_lo.push_back(job.band_lo);

    crafted_ptr.delete();
    crafted_ptr[(end_row+1)*65536+end_col+1] = 8'h2;
    if (kind == 0) begin
      crafted_ptr[end_row*65536+end_col] = 8'h5;
      crafted_ptr[end_row*65536+end_col+1] = 8'h5;
      for (i = end_row - 1, j = end_col - 1; i >= 0 && j >= 0; i--, j--) crafted_ptr[i*65536+j] = 8'h1;
    end else begin
      crafted_ptr[end_row*65536+end_col] = (kind == 1) ? 8'h3 : 8'h2;
    end

    expected = blank_result;
    expected.score = 60;
    expected.end_row = end_row;
    expected.end_col = end_col;
    expected.query_end = end_row + 1;
    expected.target_end = end_col + 1;
    expected.dropped = 1;
    expected.drop_row = end_row + 1;
    band_dp.rows = query_len;
    band_dp.width = width;
    band_dp.ptr = new[query_len * width];
    band_dp.lo = new[query_len];
    for (int row = 0; row < query_len; row++) band_dp.lo[row] = job.band_lo;
    foreach (crafted_ptr[key]) begin
      int row;
      int col;
      row = key / 65536;
      col = key % 65536;
      band_dp.ptr[row*width+col-row-job.band_lo] = crafted_ptr[key];
    end
    ref_walk(job, band_dp, expected);
    ref_zdrop_clip(job, expected);

    crafted = 1;
    run_job(0);
    crafted = 0;
    pass_lo.delete();
  endtask

  // global pair whose query holds an insertion across the given row, so the walk leaves rows inside a gap
  task automatic gap_job(input int group_log2, input int gap_row, input int gap_len, input int query_len);
    byte unsigned query[$];
    byte unsigned target[$];
    job = blank_job;
    job.mode = REF_MODE_GLOBAL;
    set_matrix(job);
    ref_random_pair(query_len, query_len, 0, 0, query, target);
    target = query;
    for (int n = 0; n < gap_len; n++) target.delete(gap_row - gap_len / 2);
    job.query = query;
    job.target = target;
    job.band_width = 32;
    job.band_lo = int'(target.size()) - int'(query.size()) - 16;
    run_job(group_log2);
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

  // one job, with the walk's moves a cycle checked against one a cycle
  task automatic rated_job(input int group_log2, input string what);
    longint cycles_before;
    longint moves_before;
    real rate;
    cycles_before = run_cycles;
    moves_before = run_moves;
    run_job(group_log2);
    rate = real'(run_moves - moves_before) / real'(run_cycles - cycles_before);
    $display("%s of %0d moves at %.3f moves a cycle", what, run_moves - moves_before, rate);
    $display("stalled cycles: %0d missing segment, %0d row not yet written, %0d staging", stall_missing,
             stall_unwritten, stall_stage);
    $display("decoded %0d rows in %0d segments while walking", rows_decoded, segments_decoded);
    if (rate < 1.0 && rate_threshold) fail($sformatf("%.3f moves a cycle on a %s", rate, what));
  endtask

  // identical sequences, so the path is one diagonal run through every block and pass
  task automatic rate_job(input int group_log2, input int query_len, input int width);
    byte unsigned query[$];
    byte unsigned target[$];
    job = blank_job;
    job.mode = REF_MODE_GLOBAL;
    set_matrix(job);
    ref_random_pair(query_len, query_len, 0, 0, query, target);
    job.query = query;
    job.target = query;
    job.band_width = width;
    job.band_lo = -(width / 2);
    rated_job(group_log2, "diagonal run");
  endtask

  // equal sequences but for random bases put into the target and then the query in turn, so the
  // path holds long E runs (left moves) and F runs (up moves) between diagonal runs
  task automatic gap_rate_job(input int query_len, input int width, input int gap_len, input int spacing);
    byte unsigned query[$];
    byte unsigned target[$];
    byte unsigned unused[$];
    int gaps;
    job = blank_job;
    job.mode = REF_MODE_GLOBAL;
    set_matrix(job);
    ref_random_pair(query_len, query_len, 0, 0, query, unused);
    target = query;
    gaps = 0;
    for (int row = query_len - spacing; row > spacing / 2; row -= spacing) begin
      for (int n = 0; n < gap_len; n++) begin
        if (gaps % 2 == 0) target.insert(row, byte'($urandom_range(0, 3)));
        else query.insert(row, byte'($urandom_range(0, 3)));
      end
      gaps++;
    end
    job.query = query;
    job.target = target;
    job.band_width = width;
    // the first gap from row 0 is the lowest, and the path keeps between its two diagonals
    job.band_lo = (((gaps - 1) % 2 == 0) ? 0 : -gap_len) - (width - gap_len) / 2;
    rated_job(0, "gap walk");
  endtask

  // local pair of match runs with gap runs put into the target and the query in turn, under
  // gap penalties low enough that the best path crosses every gap run
  task automatic local_gap_rate_job(input int query_len, input int width, input int gap_min,
                                    input int gap_max, input int run_min, input int run_max);
    byte unsigned query[$];
    byte unsigned target[$];
    byte unsigned base;
    int length;
    bit into_target;
    job = blank_job;
    job.mode = REF_MODE_LOCAL;
    set_matrix(job);
    job.gap_open = 1;
    job.gap_extend = 1;
    into_target = 1;
    while (query.size() < query_len) begin
      length = $urandom_range(run_min, run_max);
      for (int n = 0; n < length && query.size() < query_len; n++) begin
        base = byte'($urandom_range(0, 3));
        query.push_back(base);
        target.push_back(base);
      end

      length = $urandom_range(gap_min, gap_max);
      for (int n = 0; n < length && query.size() < query_len; n++) begin
        if (into_target) target.push_back(byte'($urandom_range(0, 3)));
        else query.push_back(byte'($urandom_range(0, 3)));
      end
      into_target = !into_target;
    end
    job.query = query;
    job.target = target;
    job.band_width = width;
    job.band_lo = -(width / 2);
    rated_job(0, "local gap walk");
  endtask

  // A fixed local pair of the local gap walks' shape (match runs of 60 to 100 bases, gap runs of 25
  // to 45), whose walk loses more cycles at its changes of run than the random draws above: 860
  // moves from query 11 and target 5 to query 767 and target 719, score 958.
  localparam string FIXED_GAP_QUERY = {
      "GTCGCTCGTGCGGAGTGTGGGGATGCATAGTAGACACAACATTTAGACAGCAAGCACGCATGTGCGTCCTGCAATACTAG",
      "TCCCCTCTGCACGCGGATTTCGGCCCTTCCAACGCGCCACATACCGCGGCACCGCTGCCAAGACGTACATACGGTTGACT",
      "GGGAACTGTAAAATGAGTTGGGCTGCAACGAGAGGGAAGAACGCACTATTGGTTACGCGGGCCCGCTGTTTTGCTAGATA",
      "CTTTCTTTTCTCGTCTTTTTAGCTACCGTGCCTCTAGTACGTGCGTCATATTCTCGCGAAATGGGTGCTAACTTTCTATG",
      "GCTATAGCTAAAGGGGCCAGCGGGTTAAATATTAGTGGGATCCGTGAGCTTGTGCTACTACCAGAGTTGCAGATCACGTC",
      "ACCAGTTGGGACCAATTAAGCGCGGCTAATCGAGTAAGAGCCGTGCGGTTCATTGATGGCCTGAGTGGCAGACTAACAAC",
      "GGCTAACTTGCCCCTTGTCCCTACAACCATTTGAAATAGGATGGTGAACTTCGCCTGAAGATGTTCGATCGCCATTCGGG",
      "AAACGTTGAACGGGTCAACCAGTCTCGATATATGCAAAATGGGTAGGGAACGAACGACAATATCAGGGGGGAAGTAGAGT",
      "ATTTGGTAAGCACCCTGCGATCATAGGCGGTCTGGATGGGAAGGCTCTGTAAGGACTTACAGACCGGTTTACTCCAACAT",
      "GGCGGGACCTTATGCGCTTTCCTTAGAACGAAGTAGAATCGGAAAAGG"};
  localparam string FIXED_GAP_TARGET = {
      "AGAAAGGAGCTACGTGTACAATCAGCATAGTAGACACAACATTTAGACAGCAAGCACGCATGTGCGTCCTGCAATACTAG",
      "TCCCAATTCTATGTCCTGAGAGTGGGACCCTCGCTCTGCACGCGGATTTCGGCCCTTCCAACGCGCCACATACCGCGGCA",
      "CCGCTGCCAAGACGTACATACGGTTGACTGAGAACGCACTATTGGTTACGCGGGCCCGCTGTTTTGCTAGATACTTTCTT",
      "TTCTCGTCTTCCGAGAAATTTAATGGTAGTCTGTGCGGGGTAGATTTAGCTACCGTGCCTCTAGTACGTGCGTCATATTC",
      "TCGCGAAATGGGTGCTAACTTTCTCGTGAGCTTGTGCTACTACCAGAGTTGCAGATCACGTCACCAGTTGGGACCAATTA",
      "AGCGCGGCTAATCGAGTAAGAGCCGTGCGGTTCATTGATGGCCCTCGACAGGTCTACCGCGACAATCAGGACGGCTGAGT",
      "GGCAGACTAACAACGGCTAACTTGCCCCTTGTCCCTACAACCATTTGAAATAGGATGGTGAACTTCGCCTGAAGATGTTC",
      "GATCGCCATTCGGGAATGGGTAGGGAACGAACGACAATATCAGGGGGGAAGTAGAGTATTTGGTAAGCACCCTGCGATCA",
      "TAGAGGACTTACAGACCGGTTTACTCCAACATGGCGGGACCTTATGCGCTTTCCTTAGAACGAAGTAGAATCGGAAAAGA",
      "AAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAGGACACTCGAATAGCACCATCATTTATGCTCG",
      "GAATATGGCCAATGCTCCACGTATTGCCTGTT"};

  function automatic void bases_of(input string text, ref byte unsigned bases[$]);
    bases.delete();
    for (int n = 0; n < text.len(); n++) begin
      case (text[n])
        "A": bases.push_back(8'd0);
        "C": bases.push_back(8'd1);
        "G": bases.push_back(8'd2);
        "T": bases.push_back(8'd3);
        default: bases.push_back(8'd4);
      endcase
    end
  endfunction

  task automatic fixed_gap_rate_job();
    job = blank_job;
    job.mode = REF_MODE_LOCAL;
    set_matrix(job);
    job.gap_open = 1;
    job.gap_extend = 1;
    bases_of(FIXED_GAP_QUERY, job.query);
    bases_of(FIXED_GAP_TARGET, job.target);
    job.band_width = 240;
    job.band_lo = -120;
    rated_job(0, "fixed local gap walk");
  endtask

  // cells whose pointers the walk reads, from the reference path
  task automatic mark_path();
    int i;
    int j;
    on_path.delete();
    i = expected.end_row;
    j = expected.end_col;
    on_path[i*65536+j] = 1;
    for (int w = expected.cigar.size() - 1; w >= 0; w--) begin
      int op;
      op = expected.cigar[w] & 15;
      for (int n = 0; n < int'(expected.cigar[w] >> 4) && op != 4; n++) begin
        if (op != 2) i--;
        if (op != 1) j--;
        if (i >= 0 && j >= 0) on_path[i*65536+j] = 1;
      end
    end
  endtask

  // a job whose cells off the path carry random pointers, so its records are raw
  task automatic raw_job(input int query_len, input int width);
    make_job(REF_MODE_GLOBAL, query_len, 0, width);
    ref_fill(job, dp);
    ref_best(job, dp, expected);
    ref_walk(job, dp, expected);
    mark_path();
    path_noise = 1;
    run_job(0);
    path_noise = 0;
  endtask

  // identical sequences whose end cell is the last step the core stores
  task automatic short_last_job(input int width);
    byte unsigned query[$];
    byte unsigned target[$];
    int steps;
    job = blank_job;
    job.mode = REF_MODE_GLOBAL;
    set_matrix(job);
    ref_random_pair(2 * PES, 2 * PES, 0, 0, query, target);
    job.query = query;
    job.target = query;
    job.band_width = width;
    job.band_lo = -(width - 1);
    run_job(0);
    steps = last_step() + 1 - int'(gen_core[0].u_store.info_first_step);
    $display("band %0d: %0d steps stored, %0d in the last block", width, steps, steps % BLOCK_STEPS);
    if (steps % BLOCK_STEPS != 0) short_blocks++;
  endtask

  // global pair with a deletion run at PE 0 and an insertion across a pass wrap in a one-core group
  task automatic wrap_gap_job(input int delete_row, input int delete_len, input int insert_row,
                              input int insert_len);
    byte unsigned query[$];
    byte unsigned target[$];
    byte unsigned base[$];
    byte unsigned unused[$];
    job = blank_job;
    job.mode = REF_MODE_GLOBAL;
    set_matrix(job);
    ref_random_pair(4 * PES, 4 * PES, 0, 0, base, unused);
    query = base;
    target = base;
    for (int n = 0; n < insert_len; n++) query.insert(insert_row, byte'($urandom_range(0, 3)));
    for (int n = 0; n < delete_len; n++) target.insert(delete_row + 1, byte'($urandom_range(0, 3)));
    job.query = query;
    job.target = target;
    job.band_width = 32;
    job.band_lo = int'(target.size()) - int'(query.size()) - 16;
    run_job(0);
  endtask

  // store lanes of one segment, from the index
  function automatic void segment_lanes(input int block, input int part, output int first,
                                        output int last);
    logic [38:0] entry;
    logic [38:0] next_entry;
    int offsets[3];
    entry = gen_core[0].u_store.u_index.gen_macros.gen_row[0].gen_col[0].u_macro.mem[block];
    offsets[0] = 0;
    offsets[1] = int'(entry[22:15]);
    offsets[2] = int'(entry[30:23]);
    first = int'(entry[14:0]) + offsets[part];
    if (part < 2 && offsets[part+1] != 0) begin
      last = int'(entry[14:0]) + offsets[part+1] - 1;
    end else if (block + 1 < int'(gen_core[0].u_store.info_blocks)) begin
      next_entry = gen_core[0].u_store.u_index.gen_macros.gen_row[0].gen_col[0].u_macro.mem[block+1];
      last = int'(next_entry[14:0]) - 1;
    end else begin
      last = int'(gen_core[0].u_store.info_end_lane) - 1;
    end
  endfunction

  // segments that core 0 decoded and that its walk read, as block * 4 + part
  bit segments_decoded_set[int];
  bit segments_used_set[int];

  always @(posedge clk) begin
    if (gen_core[0].u_walk.u_fetch.alloc && !gen_core[0].u_walk.u_fetch.alloc_failed)
      segments_decoded_set[int'(gen_core[0].u_walk.u_fetch.alloc_id)] = 1;
    if (|gen_core[0].u_walk.u_path.read_enable) begin
      int slot;
      slot = int'(gen_core[0].u_walk.u_path.read_slot);
      segments_used_set[int'(gen_core[0].u_walk.u_fetch.u_table.id[slot])] = 1;
    end
  end

  // a local job run twice: first to learn which segments the walk decodes and reads, then with a
  // double-bit error in a lane that only an unused segment holds, or in a used segment's own lane
  task automatic lane_error_job(input int kind, output bit exercised);
    int lane;
    int target_lane;
    int word_lanes[int];
    exercised = 0;
    make_job(REF_MODE_LOCAL, $urandom_range(60, 120), 20, 32);
    segments_decoded_set.delete();
    segments_used_set.delete();
    run_job(0);
    target_lane = -1;
    // lanes of used segments, by store word
    foreach (segments_used_set[id]) begin
      int first;
      int last;
      segment_lanes(id >> 2, id & 3, first, last);
      for (int l = first; l <= last; l++) word_lanes[l] = 1;
    end
    foreach (segments_decoded_set[id]) begin
      int first;
      int last;
      if (segments_used_set.exists(id) || target_lane >= 0) continue;
      segment_lanes(id >> 2, id & 3, first, last);
      for (int l = first; l <= last && target_lane < 0; l++) begin
        bit shares;
        shares = 0;
        for (int other = (l / STORE_LANES) * STORE_LANES; other < (l / STORE_LANES + 1) * STORE_LANES; other++)
          if (word_lanes.exists(other)) shares = 1;
        // kind 0: a lane of a decoded segment that the walk never reads, in a word no used segment holds
        // kind 1: such a lane in a store word that a used segment shares
        if (!word_lanes.exists(l) && (shares == (kind == 1))) target_lane = l;
      end
    end
    if (kind == 2) begin
      foreach (word_lanes[l]) if (target_lane < 0) target_lane = l;
    end
    if (target_lane < 0) return;
    $display("lane error of kind %0d in lane %0d, word %0d", kind, target_lane, target_lane / STORE_LANES);
    exercised = 1;
    flip_lane = target_lane;
    flip_bits = (kind == 2) ? 2 : 0;
    lane_flip = 1;
    lane_flip_poisons = (kind == 2);
    run_job(0);
    lane_flip = 0;
    flip_bits = 0;
  endtask

  // a double-bit error in the first lane of the block after a used last segment, in the store word
  // where that segment ends
  task automatic lane_next_job(output bit exercised);
    int first;
    int last;
    int next_lane;
    exercised = 0;
    make_job(REF_MODE_LOCAL, $urandom_range(60, 160), 20, $urandom_range(32, 96));
    segments_decoded_set.delete();
    segments_used_set.delete();
    run_job(0);
    foreach (segments_used_set[id]) begin
      if ((id & 3) == 2 && (id >> 2) + 1 < int'(gen_core[0].u_store.info_blocks) && !exercised) begin
        segment_lanes(id >> 2, 2, first, last);
        next_lane = last + 1;
        if (next_lane / STORE_LANES == last / STORE_LANES && !segments_used_set.exists(id + 2)) begin
          $display("lane error in lane %0d after block %0d, word %0d", next_lane, id >> 2,
                   next_lane / STORE_LANES);
          exercised = 1;
        end
      end
    end
    if (!exercised) return;
    flip_lane = next_lane;
    lane_flip = 1;
    lane_flip_poisons = 0;
    run_job(0);
    lane_flip = 0;
  endtask

  // A local job whose band moves by D at every pass from pass 2 on, alternately right and left,
  // with a path set cell by cell: a diagonal from the last row through every pass jump, or with an
  // insertion of gap_len rows that starts gap_row rows below a pass's top row and crosses the jump.
  // Every other cell holds a zero pointer, so a move that reads a cell at the wrong band step ends
  // the walk there.
  task automatic band_job(input int group_log2, input int width, input int shift, input int passes_wanted,
                          input int gap_row = -1, input int gap_len = 0, input bit lose = 0);
    int rows_per_pass;
    int query_len;
    int diagonal;
    int i;
    int j;
    int stop_row;
    ref_dp_t band_dp;

    rows_per_pass = PES << group_log2;
    query_len = passes_wanted * rows_per_pass - $urandom_range(0, rows_per_pass / 2);
    band_step = (shift < width / 2) ? shift : width / 2;
    diagonal = $urandom_range(0, 20);
    job = blank_job;
    job.mode = REF_MODE_LOCAL;
    set_matrix(job);
    for (int n = 0; n < query_len; n++) job.query.push_back(byte'($urandom_range(0, 3)));
    for (int n = 0; n < query_len + diagonal + width + gap_len + 8; n++)
      job.target.push_back(byte'($urandom_range(0, 3)));
    job.band_width = width;

    // the bands at lo and lo + D both hold the path's diagonals, diagonal - gap_len to diagonal
    pass_lo.delete();
    pass_lo.push_back(diagonal - gap_len - band_step - $urandom_range(0, width - 1 - band_step - gap_len));
    pass_lo.push_back(pass_lo[0]);
    for (int p = 2; p < passes_wanted + 1; p++)
      pass_lo.push_back(pass_lo[p-1] + ((p % 2 == 0) ? band_step : -band_step));
    job.band_lo = pass_lo[0];

    // the path, end cell first
    crafted_ptr.delete();
    i = query_len - 1;
    j = i + diagonal - gap_len;
    stop_row = $urandom_range(1, 4);
    expected = blank_result;
    expected.score = 77;
    expected.end_row = i;
    expected.end_col = j;
    expected.query_end = i + 1;
    expected.target_end = j + 1;
    while (i > stop_row) begin
      if (gap_len > 0 && i == gap_row + gap_len - 1) begin
        // insertion: the H cell opens F, and the F cells above extend it
        crafted_ptr[i*65536+j] = (gap_len > 1) ? 8'hB : 8'h3;
        for (int n = 1; n < gap_len; n++) crafted_ptr[(i-n)*65536+j] = (n < gap_len - 1) ? 8'hB : 8'h3;
        i -= gap_len;
      end else begin
        crafted_ptr[i*65536+j] = 8'h1;
        i--;
        j--;
      end
    end

    // expected walk of the reference model over the rows at their own pass's offset
    band_dp.rows = query_len;
    band_dp.width = width;
    band_dp.ptr = new[query_len * width];
    band_dp.lo = new[query_len];
    for (int row = 0; row < query_len; row++) band_dp.lo[row] = pass_lo[row/rows_per_pass];
    foreach (crafted_ptr[key]) begin
      int row;
      int col;
      row = key / 65536;
      col = key % 65536;
      band_dp.ptr[row*width+col-row-band_dp.lo[row]] = crafted_ptr[key];
    end
    ref_walk(job, band_dp, expected);

    crafted = 1;
    run_job(group_log2, lose);
    crafted = 0;
    band_step = 0;
    pass_lo.delete();
  endtask

  initial begin
    int count;
    process self;

    // The jobs come from this process's own generator. Without it Verilator draws every
    // process's values from one generator, so the stalls and delays drawn on the design's
    // timing would change the jobs of a seed whenever that timing changes.
    self = process::self();
    self.srandom($urandom);

    start = 1'b0;
    abort = 1'b0;
    walk_start_valid = '0;
    walk_start = '0;
    drive_go = '0;
    for (int c = 0; c < CORES; c++) ctx[c] = '0;
    band_valid = '0;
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
      "band_diag": begin
        for (int n = 0; n < count; n++) band_job(n % 2, 32 << (n % 3), 8 << (n % 4), 5);
      end
      "band_gap": begin
        for (int n = 0; n < count; n++) begin
          int group_log2;
          int gap_pass;
          group_log2 = n % 2;
          // The gap starts 1 to 3 rows below the top row of pass 2 or 3, so it crosses into the
          // pass above, with the band shifted right (pass 2) or left (pass 3) across the jump.
          gap_pass = 2 + (n / 2) % 2;
          band_job(group_log2, 64, 16 << (n % 3), 5,
                   (gap_pass * PES << group_log2) + $urandom_range(1, 3) - 5, 5);
        end
      end
      "one_core": random_jobs(0, count);
      "group2": random_jobs(1, count);
      "group4": random_jobs(2, count);
      "gaps": begin
        for (int g = 0; g < 3; g++) begin
          for (int n = 1; n < 4; n++) gap_job(g, n * PES, 5 + n, (4 << g) * PES);
          gap_job(g, (1 << g) * PES, 9, (4 << g) * PES);
        end
        if (handoff_seen[0][msw_trace_pkg::WALK_F] == 0) fail("no handoff in a gap between cores");
        if (handoff_seen[1][msw_trace_pkg::WALK_F] == 0) fail("no handoff in a gap across a pass wrap");
        if (handoff_seen[0][msw_trace_pkg::WALK_H] == 0 || handoff_seen[1][msw_trace_pkg::WALK_H] == 0) fail("no handoff in state H");
        $display("handoffs between cores H %0d F %0d, across a pass wrap H %0d F %0d", handoff_seen[0][msw_trace_pkg::WALK_H],
                 handoff_seen[0][msw_trace_pkg::WALK_F], handoff_seen[1][msw_trace_pkg::WALK_H], handoff_seen[1][msw_trace_pkg::WALK_F]);
      end
      "flip1": begin
        flip_bits = 1;
        random_jobs(0, count);
      end
      "flip2": begin
        flip_bits = 2;
        random_jobs(0, count);
      end
      "narrow": begin
        // bands of a few columns, some of them off the main diagonal, walked right after the stream
        walk_start_delay = 0;
        for (int n = 0; n < count; n++) begin
          make_job(n % 3, $urandom_range(20, 60), $urandom_range(0, 250), $urandom_range(3, 8));
          if (n % 3 != REF_MODE_GLOBAL) job.band_lo = -$urandom_range(0, 9);
          run_job(0);
        end
      end
      "flip_index": begin
        flip_bits = 3;
        random_jobs(0, count);
      end
      "ring": begin
        tight_ring = 1;
        drain_stall_percent = 60;
        random_jobs(0, count / 2);
        random_jobs(1, count / 2);
        // A random job stages its few words slower than the ring drains, so whether it waits
        // depends on the draw. Jobs with an indel every few bases stage a word at each change
        // of run and fill the ring on one core and across a handoff.
        $display("%0d cycles with a walker waiting for room in the staging ring in the random jobs",
                 ring_waits);
        for (int g = 0; g < 2; g++) begin
          int waits_before;
          int tries;
          waits_before = ring_waits;
          for (tries = 0; tries < 4 && ring_waits == waits_before; tries++) begin
            make_job(REF_MODE_GLOBAL, 80 << g, 0, 48, 150);
            run_job(g);
          end
          if (ring_waits == waits_before)
            fail($sformatf("no walker of a %0d-core group waited for room in the staging ring", 1 << g));
          else
            $display("%0d cycles of waiting in %0d indel jobs of a %0d-core group", ring_waits - waits_before,
                     tries, 1 << g);
        end
      end
      "stale": begin
        make_job(REF_MODE_GLOBAL, 80, 0, 32);
        inject_stale = 1;
        run_job(1);
        inject_stale = 0;
        score_only = 1;
        make_job(REF_MODE_LOCAL, 80, 10, 32);
        run_job(0);
        score_only = 0;
      end
      "abort": begin
        for (int n = 0; n < count; n++) begin
          abort_after = (n % 2 == 0) ? $urandom_range(1, 60) : 0;
          make_job(n % 3, $urandom_range(40, 120), 10, $urandom_range(16, 64));
          run_job(n % 2);
        end
      end
      "index_full": begin
        // a band of 8 columns leaves one or two PEs active in a step, so the records are a few
        // bits each and a job of more steps than the index holds fills the index before the store
        make_job(REF_MODE_GLOBAL, (TB_MAX_STEPS / (2 * PES + wrap_margin(0)) + 16) * PES, 0, 8);
        uniform_steps = 1;
        run_job(0, 1);
        if (int'(gen_core[0].u_store.info_blocks) != TB_INDEX_DEPTH)
          fail($sformatf("%0d blocks written at overflow", gen_core[0].u_store.info_blocks));
        uniform_steps = 0;
        make_job(REF_MODE_SEMI, 60, 10, 32);
        run_job(0);
      end
      "overflow": begin
        // 6.6 Mbit of raw pointers: the store would need a code under 16% of them, where
        // global jobs take about 30%
        make_job(REF_MODE_GLOBAL, 1600, 0, 1024);
        run_job(0, 1);
        make_job(REF_MODE_LOCAL, 60, 10, 32);
        run_job(0);
      end
      "rate": begin
        rate_threshold = !$test$plusargs("no_threshold");
        rate_job(0, 600, 32);
        rate_job(0, 600, 200);
      end
      "gap_rate": begin
        rate_threshold = !$test$plusargs("no_threshold");
        gap_rate_job(600, 64, 24, 60);
        gap_rate_job(600, 200, 80, 150);
        repeat (4) local_gap_rate_job(768, 240, 25, 45, 60, 100);
        fixed_gap_rate_job();
      end
      "raw": begin
        for (int n = 0; n < count; n++) raw_job($urandom_range(40, 100), $urandom_range(16, 48));
      end
      "short_last": begin
        for (int width = 17; width < 17 + 4 * count; width += 4) short_last_job(width);
        if (short_blocks == 0) fail("no job ended in a short block");
      end
      "wrap_gaps": begin
        for (int n = 0; n < count; n++) begin
          // a long insertion leaves the diagonal's landing far below the walk's
          wrap_gap_job(2 * PES, 2 + n % 4, 3 * PES - 2 - n % 3, (n % 2 == 0) ? 4 + n % 3 : 10 + n % 3);
        end
        // a left move from the H state at PE 0 out of its segment is fetched ahead by no run, so
        // deletions of every length up to a segment's steps move its start over a segment's rows
        for (int n = 0; n < SEG_ROWS; n++) wrap_gap_job(3 * PES, 2 + n, 3 * PES, 0);
        $display("at PE 0: %0d left moves, %0d up moves, %0d of them with every segment slot taken; %0d segments fetched on demand over ahead ones",
                 pe0_left, pe0_up, pe0_full, demand_evictions);
        if (pe0_left == 0) fail("no left move at PE 0");
        if (pe0_up == 0) fail("no up move across a pass wrap");
        if (pe0_full == 0) fail("no gap move at PE 0 with the fetch ahead full");
        if (demand_evictions == 0) fail("no waiting move took a slot from the fetch ahead");
      end
      "lane_error": begin
        int done_kinds[3];
        for (int n = 0; n < 3 * count; n++) begin
          bit exercised;
          lane_error_job(n % 3, exercised);
          if (exercised) done_kinds[n%3]++;
        end
        // a kind that found no place in these jobs is tried on further jobs, because
        // whether a decoded segment goes unused depends on the random job
        for (int kind = 0; kind < 3; kind++) begin
          for (int n = 0; n < 4 * count && done_kinds[kind] == 0; n++) begin
            bit exercised;
            lane_error_job(kind, exercised);
            if (exercised) done_kinds[kind]++;
          end
        end
        $display("lane errors: %0d in unused segments, %0d beside used segments, %0d in used segments",
                 done_kinds[0], done_kinds[1], done_kinds[2]);
        if (done_kinds[0] == 0 || done_kinds[1] == 0 || done_kinds[2] == 0)
          fail("a kind of lane error found no place");
      end
      "lane_next": begin
        int done_count;
        done_count = 0;
        for (int n = 0; n < count; n++) begin
          bit exercised;
          lane_next_job(exercised);
          if (exercised) done_count++;
        end
        if (done_count == 0) fail("no walk used a block's last segment beside the next block");
      end
      "abort_restart": begin
        for (int n = 0; n < count; n++) begin
          abort_after = $urandom_range(1, 40);
          restart_at_once = 1;
          make_job(n % 3, $urandom_range(40, 120), 10, $urandom_range(16, 64));
          run_job(0);
          abort_after = 0;
          restart_at_once = 0;
          make_job(n % 3, $urandom_range(40, 120), 10, $urandom_range(16, 64));
          run_job(0);
        end
      end
      "zdrop": begin
        for (int n = 0; n < count; n++) drop_job(n % 3, (n / 3) % 3, n % 9 == 0);
        $display("jobs dropped and kept: local %0d %0d, global %0d %0d, semi-global %0d %0d",
                 drops_seen[0][1], drops_seen[0][0], drops_seen[1][1], drops_seen[1][0],
                 drops_seen[2][1], drops_seen[2][0]);
        for (int mode = 0; mode < 3; mode++)
          if (drops_seen[mode][1] == 0 || drops_seen[mode][0] == 0)
            fail($sformatf("no dropped or no kept job in mode %0d", mode));
      end
      "zdrop_keep": begin
        for (int n = 0; n < count; n++) keep_job((n % 2 == 0) ? REF_MODE_GLOBAL : REF_MODE_SEMI, (n / 2) % 3);
      end
      "zdrop_code": begin
        // store bits of the same pairs without and with a threshold that never drops, which keeps
        // every source in global and semi-global mode
        for (int n = 0; n < count; n++) begin
          int lanes[2];
          longint cells;
          if (n % 2 == 0) make_job(REF_MODE_GLOBAL, 1000, 0, 128);
          else make_job(REF_MODE_SEMI, 1000, 100, 128);
          for (int z = 0; z < 2; z++) begin
            job.zdrop = z * 500000;
            run_job(0);
            lanes[z] = int'(gen_core[0].u_store.info_end_lane);
          end
          cells = 0;
          foreach (dp.computed[k]) cells += dp.computed[k];
          $display("zdrop code mode %0d: %.1f%% of the raw pointer bits with Z = 0, %.1f%% with Z above 0",
                   job.mode, 100.0 * 32 * lanes[0] / (4.0 * cells), 100.0 * 32 * lanes[1] / (4.0 * cells));
        end
      end
      "band_lost": begin
        // adaptive streams whose stores lose blocks, with each core's lost row checked
        lose_forced = 1;
        for (int n = 0; n < count; n++) begin
          for (int c = 0; c < CORES; c++) lose_block[c] = $urandom_range(0, 5);
          band_job(n % 2, 32 << (n % 3), 8 << (n % 4), 5, -1, 0, 1);
        end
        for (int c = 0; c < CORES; c++) lose_block[c] = -1;
      end
      "zdrop_lost": begin
        lose_forced = 1;
        for (int n = 0; n < count; n++) begin
          bit ran;
          ran = 0;
          for (int tries = 0; tries < 20 && !ran; tries++) lost_job(n % 3, n % 3, (n / 3) % 3, ran);
        end
        $display("dropped jobs with the lost row before, at and after the end cell's row: %0d %0d %0d",
                 lost_outcomes[0], lost_outcomes[1], lost_outcomes[2]);
        if (lost_outcomes[0] == 0 || lost_outcomes[1] == 0 || lost_outcomes[2] == 0)
          fail("a case of lost row never ran");
      end
      default: fail({"unknown test ", test_name});
    endcase

    finish_test();
  end

  // path trace
  initial trace_path = $test$plusargs("trace");
  for (genvar c = 0; c < CORES; c++) begin : gen_trace
    always @(posedge clk) begin
      if (trace_path && gen_core[c].u_walk.u_path.phase != 3'd0)
        $display("%0t core %0d at (%0d,%0d) step %0d pe %0d state %0d pointer %h advance %b", $time, c,
                 gen_core[c].u_walk.u_path.row, gen_core[c].u_walk.u_path.col,
                 gen_core[c].u_walk.u_path.here_step, gen_core[c].u_walk.u_path.here_pe,
                 gen_core[c].u_walk.u_path.state, gen_core[c].u_walk.u_path.ptr,
                 gen_core[c].u_walk.u_path.advance);
      if (trace_path && gen_core[c].u_walk.u_path.phase != 3'd0)
        $display("      read %b addr %0d first %0d here %p", gen_core[c].u_walk.u_path.read_enable,
                 gen_core[c].u_walk.u_path.read_addr, gen_core[c].u_walk.info_first_step,
                 gen_core[c].u_walk.u_path.place[0]);
      if (trace_path && gen_core[c].u_walk.u_path.phase != 3'd0)
        $display("      target %b %p hit %b segvalid %b ready %b room %b free %b rows %b", gen_core[c].u_walk.u_fetch.target_valid,
                 gen_core[c].u_walk.u_fetch.target_id[0], gen_core[c].u_walk.u_fetch.entries_hit,
                 gen_core[c].u_walk.u_fetch.seg_valid,
                 gen_core[c].u_walk.u_fetch.seg_ready, gen_core[c].u_walk.u_fetch.queue_level,
                 gen_core[c].u_walk.u_fetch.free_valid, gen_core[c].u_walk.u_fetch.row_valid);
      if (trace_path && gen_core[c].u_walk.u_fetch.index_req_valid && gen_core[c].u_walk.u_fetch.index_req_ready)
        $display("      index read %0d", gen_core[c].u_walk.u_fetch.index_req_addr);
      if (trace_path && gen_core[c].u_walk.u_path.phase != 3'd0)
        $display("      needs %b %p known %b ahead %b %p", gen_core[c].u_walk.u_fetch.need_valid, gen_core[c].u_walk.u_fetch.need_block, gen_core[c].u_walk.u_fetch.need_known, gen_core[c].u_walk.u_fetch.ahead_valid, gen_core[c].u_walk.u_fetch.ahead_id);
      for (int d = 0; d < 3; d++) if (trace_path && gen_core[c].u_walk.u_fetch.seg_done[d])
        $display("      done decoder %0d", d);
      if (trace_path && gen_core[c].u_walk.u_fetch.alloc)
        $display("      alloc slot %0d id %p steps %0d failed %b", gen_core[c].u_walk.u_fetch.alloc_slot,
                 gen_core[c].u_walk.u_fetch.alloc_id, gen_core[c].u_walk.u_fetch.cell_row[0],
                 gen_core[c].u_walk.u_fetch.alloc_failed);
    end
  end

  // band announcements, one a pass to every core, as the pass controller makes them
  for (genvar c = 0; c < CORES; c++) begin : gen_band
    assign band[c].valid = band_valid[c];
    assign band[c].pass  = band_pass;
    assign band[c].lo    = band_lo;
  end

  // The pass controller's table of every announced pass, read by the walker with the data in the
  // next cycle. Each entry holds the offset of its pass and of the pass before it.
  for (genvar c = 0; c < CORES; c++) begin : gen_table
    band_off_t table_lo  [int];

    always @(posedge clk) begin
      if (band[c].valid) table_lo[int'(band[c].pass)] = band[c].lo;
      if (walk_table[c].read) begin
        if (table_lo.exists(int'(walk_table[c].pass))) begin
          walk_table[c].lo <= table_lo[int'(walk_table[c].pass)];
          walk_table[c].prev <= (walk_table[c].pass == '0) ? table_lo[0] :
              table_lo[int'(walk_table[c].pass)-1];
        end else begin
          walk_table[c].lo   <= 'x;
          walk_table[c].prev <= 'x;
        end
      end
    end
  end

  // Pass p is announced once every core of the group has driven pass p-2, so an announcement
  // runs at most two passes ahead of a core's pointer words, as the decision lag allows.
  always @(posedge clk) begin
    band_valid <= '0;
    if (announcing && announced < passes) begin
      int slowest;
      slowest = driven_step[0];
      for (int c = 1; c < group_cores; c++) if (driven_step[c] < slowest) slowest = driven_step[c];
      if (announced < 2 || slowest >= (announced - 2) * period) begin
        band_valid <= CORES'((1 << group_cores) - 1);
        band_pass <= pass_t'(announced);
        band_lo <= band_off_t'(pass_lo[announced]);
        announced <= announced + 1;
      end
    end
  end
