module tb_band_ctrl
  import msw_pkg::*;
#(
    parameter int PES = 16
);

  localparam int READERS = 2;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  logic                         start;
  logic                         clear;
  job_ctx_t                     ctx;
  job_ctx_t                     job_ctx;
  logic                         last_core;
  logic                         adaptive;
  logic                         cell_valid;
  pass_t                        cell_pass;
  band_width_t                  cell_step;
  logic                         cell_computed;
  score_t                       cell_h;
  logic                         evt_pending;
  band_off_t                    evt_lo;
  logic                         evt_taken;
  logic                         band_valid;
  band_off_t                    band_lo;
  pass_t                        read_pass     [READERS];
  logic                         read_known    [READERS];
  band_off_t                    read_lo       [READERS];
  logic signed [BAND_SHIFT_W:0] read_shift    [READERS];
  logic                         table_read;
  pass_t                        table_pass;
  band_off_t                    table_lo;

  msw_band_if band ();
  msw_band_rd_if walk_table ();

  // no walker reads the band table here
  assign walk_table.read = 1'b0;
  assign walk_table.pass = '0;

  always_ff @(posedge clk) if (start) job_ctx <= ctx;

  msw_band_ctrl #(
      .PES    (PES),
      .READERS(READERS)
  ) u_band (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .clear        (clear),
      .mode         (job_ctx.mode),
      .band_lo_start(job_ctx.band_lo),
      .width        (job_ctx.band_width),
      .passes       (job_ctx.passes),
      .band_step    (job_ctx.band_step),
      .clip_lo      (job_ctx.clip_lo),
      .clip_hi      (job_ctx.clip_hi),
      .last_core    (last_core),
      .adaptive     (adaptive),
      .cell_valid   (cell_valid),
      .cell_pass    (cell_pass),
      .cell_step    (cell_step),
      .cell_computed(cell_computed),
      .cell_h       (cell_h),
      .evt_pending  (evt_pending),
      .evt_lo       (evt_lo),
      .evt_taken    (evt_taken),
      .band_valid   (band_valid),
      .band_lo      (band_lo),
      .read_pass    (read_pass),
      .read_known   (read_known),
      .read_lo      (read_lo),
      .read_shift   (read_shift),
      .table_read   (table_read),
      .table_pass   (table_pass),
      .table_lo     (table_lo),
      .band         (band),
      .walk_table   (walk_table)
  );

  // one job of the bench: its rows and the offsets the rule gives
  typedef struct {
    int mode;
    int width;
    int shift;
    int lo;
    int passes;
    int reach_a;
    int reach_b;
  } band_job_t;

  band_job_t job;
  int        row_h            [] [];
  bit        row_computed     [] [];
  int        expect_lo        [];
  int        errors;
  int        total_errors = 0;
  int        decisions_seen;
  int        announced_seen;
  int        relay_min = 1;
  int        relay_max = 20;
  bit        settled;
  int        cover_hold;
  int        cover_left;
  int        cover_right;
  int        cover_capped;
  int        cover_clip_lo;
  int        cover_clip_hi;

  task automatic fail(input string why);
    errors++;
    if (errors <= 10) $display("band: %s", why);
  endtask

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // the specification's rule, pass by pass
  function automatic void expected_offsets();
    int best_h;
    int best_m;
    bit found;
    int move;
    int next;
    int low;
    int high;
    expect_lo = new[job.passes];
    expect_lo[0] = job.lo;
    if (job.passes > 1) expect_lo[1] = job.lo;
    for (int p = 0; p + 2 < job.passes; p++) begin
      found  = 0;
      best_h = 0;
      best_m = 0;
      for (int m = 0; m < job.width; m++) begin
        if (!row_computed[p][m] || row_h[p][m] == int'(SCORE_NEG_INF)) continue;
        if (!found || row_h[p][m] > best_h) begin
          found  = 1;
          best_h = row_h[p][m];
          best_m = m;
        end
      end
      if (!found || (job.mode == 0 && best_h == 0)) begin
        move = 0;
        cover_hold++;
      end else begin
        move = expect_lo[p] + best_m - job.width / 2 - expect_lo[p+1];
        if (move > job.shift || move < -job.shift) cover_capped++;
        move = clamp(move, -job.shift, job.shift);
        if (move < 0) cover_left++;
        if (move > 0) cover_right++;
      end
      next = expect_lo[p+1] + move;
      if (job.mode != 0) begin
        low  = job.reach_a - job.shift * (job.passes - 1 - (p + 2));
        high = job.reach_b + job.shift * (job.passes - 1 - (p + 2));
        if (next < low) cover_clip_lo++;
        if (next > high) cover_clip_hi++;
        next = clamp(next, low, high);
      end
      expect_lo[p+2] = next;
    end
  endfunction

  // decisions back to the core after the scheduler's delay
  int relay_lo  [$];
  int relay_time[$];
  int now = 0;

  always @(posedge clk) begin
    now++;
    if (rst_n && evt_pending) begin
      decisions_seen++;
      if (decisions_seen + 1 >= job.passes) begin
        fail($sformatf("decision %0d beyond pass %0d", decisions_seen, job.passes - 1));
      end else if (int'(evt_lo) != expect_lo[decisions_seen+1]) begin
        fail($sformatf(
             "pass %0d offset %0d expected %0d",
             decisions_seen + 1,
             evt_lo,
             expect_lo[decisions_seen+1]
             ));
      end
      relay_lo.push_back(int'(evt_lo));
      relay_time.push_back(now + $urandom_range(relay_min, relay_max));
    end
  end

  assign evt_taken = evt_pending;

  always @(negedge clk) begin
    band_valid <= 1'b0;
    if (relay_time.size() > 0 && relay_time[0] <= now) begin
      band_valid <= 1'b1;
      band_lo    <= band_off_t'(relay_lo.pop_front());
      void'(relay_time.pop_front());
    end
  end

  // announcements in pass order with the offsets of the rule
  always @(posedge clk) begin
    if (rst_n && band.valid) begin
      if (int'(band.pass) != announced_seen) begin
        fail($sformatf("pass %0d announced in place of %0d", band.pass, announced_seen));
      end else if (int'(band.lo) != expect_lo[announced_seen]) begin
        fail($sformatf(
             "pass %0d announced at %0d expected %0d", band.pass, band.lo, expect_lo[announced_seen]
             ));
      end
      announced_seen++;
    end
  end

  // the offset readers see only known passes, with their shift from the pass before
  always @(negedge clk) begin
    if (rst_n && settled && read_known[0] && int'(read_pass[0]) < job.passes &&
        int'(read_pass[0]) + 4 >= int'(u_band.known)) begin
      if (int'(read_lo[0]) != expect_lo[read_pass[0]])
        fail($sformatf(
             "reader: pass %0d at %0d expected %0d",
             read_pass[0],
             read_lo[0],
             expect_lo[read_pass[0]]
             ));
      if (read_pass[0] != '0 && int'(read_shift[0]) !=
          expect_lo[read_pass[0]] - expect_lo[read_pass[0]-1])
        fail($sformatf("reader: pass %0d shift %0d", read_pass[0], read_shift[0]));
    end
  end

  task automatic cell_gap();
    cell_valid <= 1'b0;
    @(negedge clk);
  endtask

  task automatic send_row(input int pass);
    // Drop cell_valid only in a gap, so that it is written once a step. Verilator keeps the
    // first of two nonblocking writes in one step and lost every cell sent right after another.
    for (int m = 0; m < job.width; m++) begin
      while ($urandom_range(0, 3) == 0) cell_gap();
      cell_valid    <= 1'b1;
      cell_pass     <= pass_t'(pass);
      cell_step     <= band_width_t'(m);
      cell_computed <= row_computed[pass][m];
      cell_h        <= score_t'(row_h[pass][m]);
      @(negedge clk);
    end
    cell_valid <= 1'b0;
  endtask

  // rows of the job: a peak at a chosen column, or none in the held cases
  function automatic void make_rows(input int kind);
    int peak;
    row_h = new[job.passes];
    row_computed = new[job.passes];
    for (int p = 0; p < job.passes; p++) begin
      row_h[p] = new[job.width];
      row_computed[p] = new[job.width];
      peak = $urandom_range(0, job.width - 1);
      for (int m = 0; m < job.width; m++) begin
        row_computed[p][m] = $urandom_range(0, 9) != 0;
        row_h[p][m] = (job.mode == 0) ? $urandom_range(0, 30) : -int'($urandom_range(0, 3000));
        case (kind)
          1: row_computed[p][m] = 0;
          2: row_h[p][m] = int'(SCORE_NEG_INF);
          3: row_h[p][m] = 0;
          4: row_h[p][m] = (m == 0 || m == job.width - 1) ? 500 : 7;
          default: ;
        endcase
        if (kind == 0 && m == peak) row_h[p][m] = 1000 + p;
      end
    end
  endfunction

  task automatic run_job(input band_job_t new_job, input int kind, input string name,
                         input int abort_after_rows = -1);
    int guard;
    job = new_job;
    make_rows(kind);
    expected_offsets();
    errors = 0;
    decisions_seen = 0;
    announced_seen = 0;
    relay_lo.delete();
    relay_time.delete();
    ctx = '0;
    ctx.mode = (job.mode == 0) ? MODE_LOCAL : (job.mode == 1) ? MODE_GLOBAL : MODE_SEMI;
    ctx.band_lo = band_lo_t'(job.lo);
    ctx.band_width = band_width_t'(job.width);
    ctx.passes = pass_t'(job.passes);
    ctx.band_step = band_shift_t'(job.shift);
    ctx.clip_lo = band_off_t'(job.reach_a - job.shift * (job.passes - 3));
    ctx.clip_hi = band_off_t'(job.reach_b + job.shift * (job.passes - 3));
    if (job.mode == 0) begin
      ctx.clip_lo = {1'b1, {(BAND_OFF_W - 1) {1'b0}}};
      ctx.clip_hi = {1'b0, {(BAND_OFF_W - 1) {1'b1}}};
    end
    settled = 0;
    start   = 1;
    @(negedge clk);
    start = 0;
    ctx   = 'x;
    @(negedge clk);
    settled = 1;
    for (int p = 0; p < job.passes; p++) begin
      if (p == abort_after_rows) begin
        settled = 0;
        clear   = 1;
        @(negedge clk);
        clear = 0;
        relay_lo.delete();
        relay_time.delete();
        repeat (30) @(negedge clk);
        return;
      end
      send_row(p);
      repeat ($urandom_range(8, 40)) @(negedge clk);
    end
    guard = 0;
    while (announced_seen < job.passes && guard < 200) begin
      @(negedge clk);
      guard++;
    end
    if (announced_seen != job.passes)
      fail($sformatf("%0d of %0d passes announced", announced_seen, job.passes));
    if (job.shift != 0 && decisions_seen != ((job.passes > 2) ? job.passes - 2 : 0))
      fail($sformatf("%0d decisions for %0d passes", decisions_seen, job.passes));
    if (job.shift == 0 && decisions_seen != 0) fail("decision in a static job");

    // the table holds every pass's offset for the result's column
    for (int p = 0; p < job.passes; p++) begin
      table_read <= 1'b1;
      table_pass <= pass_t'(p);
      @(negedge clk);
      table_read <= 1'b0;
      @(negedge clk);
      if (job.shift != 0 && int'(table_lo) != expect_lo[p])
        fail($sformatf("table: pass %0d at %0d expected %0d", p, table_lo, expect_lo[p]));
    end
    if (errors != 0) $display("band: %s: %0d mismatches", name, errors);
    total_errors += errors;
  endtask

  function automatic band_job_t make_job(input int mode, input int width, input int shift,
                                         input int lo, input int passes);
    band_job_t new_job;
    new_job.mode = mode;
    new_job.width = width;
    new_job.shift = (shift < width / 2) ? shift : width / 2;
    new_job.lo = lo;
    new_job.passes = passes;
    new_job.reach_a = -40000;
    new_job.reach_b = 40000;
    return new_job;
  endfunction

  // this pass's row index plays the reader's pass
  always @(negedge clk) read_pass[0] <= pass_t'($urandom_range(0, job.passes + 1));
  assign read_pass[1] = '0;

  initial begin
    band_job_t new_job;
    start = 0;
    clear = 0;
    last_core = 1;
    cell_valid = 0;
    table_read = 0;
    table_pass = '0;
    band_valid = 0;
    ctx = '0;
    job.passes = 1;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // moves toward the peak, within the step
    for (int n = 0; n < 12; n++) begin
      new_job = make_job(
          n % 3,
          $urandom_range(
              4, 200
          ),
          $urandom_range(
              1, 64
          ),
          -int'($urandom_range(
              0, 100
          )),
          $urandom_range(
              3, 12)
      );
      run_job(new_job, 0, $sformatf("peak %0d", n));
    end

    // held rows: none computed, all at NEG_INF, a local row at zero
    for (int mode = 0; mode < 3; mode++) begin
      run_job(make_job(mode, 40, 8, -5, 6), 1, "no computed cell");
      run_job(make_job(mode, 40, 8, -5, 6), 2, "row at NEG_INF");
    end
    run_job(make_job(0, 40, 8, -5, 6), 3, "local row at zero");

    // ties go to the smallest column, so the band moves left
    for (int mode = 0; mode < 3; mode++) run_job(make_job(mode, 64, 64, 0, 8), 4, "tied ends");

    // reach clips at both ends, in global and semi-global mode
    for (int mode = 1; mode < 3; mode++) begin
      for (int n = 0; n < 4; n++) begin
        new_job = make_job(
            mode,
            $urandom_range(
                8, 100
            ),
            $urandom_range(
                1, 40
            ),
            -int'($urandom_range(
                0, 20
            )),
            $urandom_range(
                4, 10)
        );
        if (n % 2 == 0) begin
          new_job.reach_a = new_job.lo + new_job.shift * (new_job.passes - 2) -
              $urandom_range(0, new_job.shift);
          new_job.reach_b = new_job.reach_a + $urandom_range(0, 3);
        end else begin
          new_job.reach_b = new_job.lo - new_job.shift * (new_job.passes - 2) +
              $urandom_range(0, new_job.shift);
          new_job.reach_a = new_job.reach_b - $urandom_range(0, 3);
        end
        run_job(new_job, 0, $sformatf("reach mode %0d, %0d", mode, n));
      end
    end

    // a job of 1,024 passes and a static job announce every pass
    run_job(make_job(1, 128, 64, -1000, 1024), 0, "1,024 passes");
    run_job(make_job(2, 100, 0, -30, 9), 0, "static");
    run_job(make_job(0, 100, 0, 4, 1), 0, "static, one pass");
    run_job(make_job(0, 10, 5, 4, 2), 0, "two passes");

    // an abort, and the next job restarts its offsets from the descriptor
    run_job(make_job(1, 80, 16, -10, 8), 0, "aborted", 4);
    run_job(make_job(1, 80, 16, -12, 8), 0, "after the abort");

    $display("band: held %0d, left %0d, right %0d, capped %0d, clipped low %0d, high %0d",
             cover_hold, cover_left, cover_right, cover_capped, cover_clip_lo, cover_clip_hi);
    if (cover_hold == 0 || cover_left == 0 || cover_right == 0 || cover_capped == 0 ||
        cover_clip_lo == 0 || cover_clip_hi == 0) begin
      $display("band: a decision case was not reached");
      total_errors++;
    end
    if (total_errors == 0) begin
      $display("TEST lane_band_decision PASS");
    end else begin
      $display("TEST lane_band_decision FAIL %0d mismatches", total_errors);
      $error("band test failed");
    end
    $finish;
  end

endmodule
