module tb_tbcode #(
    parameter int PES = 64,
    parameter int TB_STORE_KIB = 128
);
  import msw_pkg::*;
  import msw_trace_pkg::*;
  import msw_ref_pkg::*;
  import msw_ref_code_pkg::*;

  localparam int STORE_LANES = TB_STORE_KIB / 8;
  localparam int WORD_W = STORE_LANES * LANE_W;
  localparam int TOTAL_LANES = STORE_DEPTH * STORE_LANES;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int BLOCK_MAX_LANES = (BLOCK_STEPS * record_max_bits(PES) + LANE_W - 1) / LANE_W + 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                             start;
  logic                             abort;
  job_ctx_t                         ctx;
  logic                             tb_overflow;
  qlen_t                            lost_row;
  logic                             ptr_space;
  logic                             info_done;
  step_t                            info_first_step;
  logic         [  BLOCK_INDEX_W:0] info_blocks;
  logic         [LANE_ADDR_MAX_W:0] info_end_lane;
  ras_evt_t                         ras;
  logic                             index_req_valid;
  logic         [BLOCK_INDEX_W-1:0] index_req_addr;
  logic                             index_req_ready;
  logic                             index_rsp_valid;
  index_entry_t                     index_rsp_data;
  logic                             index_rsp_error;
  logic                             word_req_valid;
  logic         [ STORE_ADDR_W-1:0] word_req_addr;
  logic                             word_req_ready;
  logic                             word_rsp_valid;
  logic         [       WORD_W-1:0] word_rsp_data;
  logic         [  STORE_LANES-1:0] word_rsp_lane_error;

  msw_ptr_if #(.PES(PES)) ptr ();
  msw_band_if band ();

  msw_tb_store #(
      .PES         (PES),
      .TB_STORE_KIB(TB_STORE_KIB)
  ) u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .ptr                (ptr),
      .band               (band),
      .start              (start),
      .abort              (abort),
      .ctx                (ctx),
      .core_id            ('0),
      .tb_overflow        (tb_overflow),
      .lost_row           (lost_row),
      .ptr_space          (ptr_space),
      .index_req_valid    (index_req_valid),
      .index_req_ready    (index_req_ready),
      .index_req_addr     (index_req_addr),
      .index_rsp_valid    (index_rsp_valid),
      .index_rsp_data     (index_rsp_data),
      .index_rsp_error    (index_rsp_error),
      .word_req_valid     (word_req_valid),
      .word_req_ready     (word_req_ready),
      .word_req_addr      (word_req_addr),
      .word_rsp_valid     (word_rsp_valid),
      .word_rsp_data      (word_rsp_data),
      .word_rsp_lane_error(word_rsp_lane_error),
      .info_done          (info_done),
      .info_first_step    (info_first_step),
      .info_blocks        (info_blocks),
      .info_end_lane      (info_end_lane),
      .ras                (ras)
  );

  // pairs with 5% substitutions and 1% indels
  int query_len = 1000;
  int flank = 100;
  int width = 256;
  int pairs = 2;
  int group_log2 = 0;
  int limit = 1;
  int abort_after = 0;
  int random_jobs = 0;
  int behind_jobs = 0;
  int behind_fitting = 0;
  // adaptive band: the shift S, and a net drift of the path in insertions or deletions a thousand
  // unless +drifting=0 keeps the simulated pairs
  int shift = 0;
  // a Z-drop threshold above 0, whose jobs keep the sources that a running best can have
  int zdrop = 0;
  int drift = 0;
  int drifting = 1;
  int modes[$];
  string name = "tbcode";
  int failures = 0;
  int checks = 0;
  // jobs whose store overflowed, with their lost row checked
  int lost_checks = 0;
  string mode_name[3] = '{"local", "global", "semi-global"};

  function automatic int wrap_margin_of(input int group_log2);
    return 8 * (1 << group_log2) + 40;
  endfunction

  // The steps leave as the pass controller sends them. A step is enabled in a cycle
  // with ptr_space high and reaches the store two cycles later, and a step drawn with
  // a gap after it holds the next one back for a cycle.
  typedef struct {
    step_t                step;
    logic [PES*PTR_W-1:0] word;
    logic [PES-1:0]       mask;
    logic                 last;
    logic                 gap;
  } step_entry_t;

  step_entry_t pending          [$];

  // Pass offsets of an adaptive job go to the store's band port. Pass p is announced once the
  // steps of pass p-2 are under way, and a step waits for the announcement of its own pass.
  int          band_step = 0;
  code_geom_t  band_geom;
  int          announced = 0;
  int          driven_pass = 0;
  step_entry_t advancing;
  logic        advance = 1'b0;
  logic        hold = 1'b0;
  longint      space_stalls = 0;
  int          waiting = 0;

  task automatic read_word(input int address, output logic [WORD_W-1:0] data);
    word_req_valid <= 1'b1;
    word_req_addr  <= STORE_ADDR_W'(address);
    do @(posedge clk); while (!word_req_ready);
    word_req_valid <= 1'b0;
    do @(posedge clk); while (!word_rsp_valid);
    data = word_rsp_data;
  endtask

  task automatic read_index(input int address, output index_entry_t data);
    index_req_valid <= 1'b1;
    index_req_addr  <= BLOCK_INDEX_W'(address);
    do @(posedge clk); while (!index_req_ready);
    index_req_valid <= 1'b0;
    do @(posedge clk); while (!index_rsp_valid);
    data = index_rsp_data;
  endtask

  // one pair through the store of every core of its group
  task automatic measure_pair(input int mode, output longint bits, output longint cells);
    ref_job_t job;
    ref_dp_t  dp;

    ref_simulated_job(mode, query_len, flank, width, job);
    if (shift > 0 && drifting != 0) begin
      drifting_job(mode, job);
    end else if (shift > 0) begin
      ref_set_band(job, shift, group_log2, PES);
      if (ref_job_invalid(job, group_log2))
        $fatal(1, "adaptive %s job is invalid", mode_name[mode]);
    end
    ref_fill(job, dp);
    if (shift > 0) show_offsets(mode, dp.pass_lo);

    bits  = 0;
    cells = 0;
    for (int core = 0; core < (1 << group_log2); core++) begin
      longint core_bits;
      longint core_cells;
      if (abort_after > 0) measure(job, dp, core, abort_after, core_bits, core_cells);
      measure(job, dp, core, 0, core_bits, core_cells);
      bits += core_bits;
      cells += core_cells;
    end
  endtask

  // how far the band of a pair moved
  function automatic void show_offsets(input int mode, input int pass_lo[$]);
    int lowest;
    int highest;
    int largest_move;
    int moves;
    lowest = pass_lo[0];
    highest = pass_lo[0];
    largest_move = 0;
    moves = 0;
    for (int pass = 1; pass < pass_lo.size(); pass++) begin
      int move;
      move = pass_lo[pass] - pass_lo[pass-1];
      if (move < 0) move = -move;
      if (move > largest_move) largest_move = move;
      if (move > 0) moves++;
      if (pass_lo[pass] < lowest) lowest = pass_lo[pass];
      if (pass_lo[pass] > highest) highest = pass_lo[pass];
    end
    $display("tbcode offsets %s: %0d passes, %0d moves of up to %0d, offsets %0d to %0d",
             mode_name[mode], pass_lo.size(), moves, largest_move, lowest, highest);
  endfunction

  // A pair whose path drifts by half the band's step a pass (the drift of the top-level band
  // tests, at most 25%), unless +drift gives it in insertions or deletions a thousand. A global
  // job's target ends where the query does, and its band starts halfway along the drift so that
  // the descriptor passes the reach check.
  task automatic drifting_job(input int mode, inout ref_job_t job);
    byte unsigned query[$];
    byte unsigned target[$];
    int target_len;
    int step;
    step = (shift < width / 2) ? shift : width / 2;
    if (drift == 0) drift = 500 * step / (PES << group_log2);
    if (drift > 250) drift = 250;
    target_len = query_len + flank + (query_len * (drift < 0 ? 0 : drift)) / 1000 + 50;
    ref_drifting_pair(query_len, target_len, 30, drift, query, target);
    if (mode == REF_MODE_GLOBAL) begin
      int end_col;
      end_col = query_len + (query_len * drift) / 1000;
      while (target.size() > end_col && target.size() > 1) void'(target.pop_back());
    end
    job.query = query;
    job.target = target;
    job.band_lo = (mode == REF_MODE_GLOBAL) ? (int'(target.size()) - int'(query.size())) / 2 -
        width / 2 : -(width / 2);
    ref_set_band(job, shift, group_log2, PES);
    if (ref_job_invalid(job, group_log2)) $fatal(1, "drifting %s job is invalid", mode_name[mode]);
  endtask

  // A job with Z above 0 in global or semi-global mode keeps the source of every cell on row 0 or
  // in column 0, where the running best can have a source other than the diagonal: every cell of
  // PE 0 and every cell that starts its row or whose PE had no cell in the step before. The
  // reference encoder keeps the source of a cell marked on the last query row, so the step goes in
  // with those cells marked as well.
  code_mask_t before_mask;

  function automatic void pack_step(ref code_pack_t pack, input code_geom_t geom, input int mode,
                                    input code_row_t row);
    code_active_t active;
    active = code_active(geom, pack.first_step + pack.steps + pack.ahead.size());
    if (zdrop > 0 && mode != CODE_MODE_LOCAL) begin
      for (int pe = 0; pe < PES; pe++)
        if (active.mask[pe] && (pe == 0 || active.start[pe] || !before_mask[pe]))
          active.last_row[pe] = 1'b1;
    end
    before_mask = active.mask;
    pack.ahead_rows.push_back(row);
    pack.ahead.push_back(active);
    if (pack.ahead.size() == 3) code_pack_code(pack);
  endfunction

  // one core's share of a pair through the store, checked against the reference encoder
  task automatic measure(input ref_job_t job, const ref ref_dp_t dp, input int core,
                         input int stop_after, output longint bits, output longint cells);
    code_geom_t geom;
    int rows;
    int period;
    int step;
    rows = PES << group_log2;
    step = (shift == 0) ? 0 : (shift < width / 2) ? shift : width / 2;
    period = (width > 2 * rows + wrap_margin_of(group_log2) + step) ? width :
        2 * rows + wrap_margin_of(group_log2) + step;
    geom = code_geometry(PES, period, width, job.band_lo, job.query.size(), job.target.size(),
                         group_log2, core);
    if (step > 0) code_set_offsets(geom, dp.pass_lo);
    band_step = step;
    run_core(geom, job.mode, dp, -1, stop_after, bits, cells);
    band_step = 0;
  endtask

  // rows drawn around the palettes, a literal for noise_permille of the cells
  function automatic code_row_t random_row(input int noise_permille);
    code_row_t row;
    int split;
    split = $urandom_range(0, PES);
    row   = '0;
    for (int pe = 0; pe < PES; pe++) begin
      int draw;
      int palette;
      palette = (pe < split) ? 0 : 1;
      draw = $urandom_range(0, 999);
      if (draw < noise_permille) row[4*pe+:4] = 4'($urandom_range(0, 15));
      else if (draw < 250) row[4*pe+:4] = 4'(CODE_SECONDARY[palette]);
      else row[4*pe+:4] = 4'(CODE_PRIMARY[palette]);
    end
    return row;
  endfunction

  // random geometry, groups included, with random rows
  task automatic measure_random(input int trial);
    code_geom_t geom;
    ref_dp_t dp;
    longint bits;
    longint cells;
    int group;
    int band;
    int rows;
    int period;
    int query_rows;
    group = $urandom_range(0, 2);
    band = (trial % 3 == 0) ? $urandom_range(100, 700) : $urandom_range(1, 200);
    rows = PES << group;
    period = (band > 2 * rows + wrap_margin_of(group)) ? band : 2 * rows + wrap_margin_of(group);
    query_rows = $urandom_range(1, 6 * rows);
    geom = code_geometry(
        PES,
        period,
        band,
        $urandom_range(
            0, band + 100
        ) - band - 50,
        query_rows,
        $urandom_range(
            1, query_rows + 300
        ),
        group,
        $urandom_range(
            0, (1 << group) - 1)
    );
    run_core(geom, 0, dp, (trial % 4 == 3) ? 1000 : $urandom_range(0, 300), 0, bits, cells);
  endtask

  // Random rows over bands wide enough for records above the store word, on queries
  // short enough that most jobs fit the store.
  task automatic measure_behind(input int trial);
    code_geom_t geom;
    ref_dp_t dp;
    longint bits;
    longint cells;
    int group;
    int band;
    int rows;
    int period;
    int query_rows;
    group = $urandom_range(0, 1);
    band = $urandom_range(130, 300);
    rows = PES << group;
    period = (band > 2 * rows + wrap_margin_of(group)) ? band : 2 * rows + wrap_margin_of(group);
    query_rows = $urandom_range(rows, 6 * rows);
    geom = code_geometry(
        PES,
        period,
        band,
        -(band / 2),
        query_rows,
        query_rows + 100,
        group,
        $urandom_range(
            0, (1 << group) - 1)
    );
    run_core(geom, 0, dp, (trial % 2 == 0) ? 1000 : 400, 0, bits, cells);
  endtask

  // a core's stream through the store, rows from the DP matrix or random when noise is set
  task automatic run_core(input code_geom_t geom, input int mode, const ref ref_dp_t dp,
                          input int noise, input int stop_after, output longint bits,
                          output longint cells);
    code_pack_t pack;
    longint first;
    longint last;
    int end_lane;
    int mismatches;
    bit fits;
    int lost_block;
    int want_lost;
    longint stalls_before;

    first = code_first_step(geom);
    last  = code_last_step(geom);
    bits  = 0;
    cells = 0;
    if (first > last) return;

    ctx = '0;
    ctx.mode = mode_e'(mode);
    ctx.period = period_t'(geom.period);
    ctx.band_width = band_width_t'(geom.width);
    ctx.band_lo = band_lo_t'(geom.band_lo);
    ctx.query_len = qlen_t'(geom.query_len);
    ctx.target_len = tlen_t'(geom.target_len);
    ctx.passes = pass_t'(geom.passes);
    ctx.group_log2 = 3'(geom.group_log2);
    ctx.group_pos = core_id_t'(geom.group_pos);
    ctx.band_step = band_shift_t'(band_step);
    ctx.zdrop = zdrop_t'(zdrop);
    band_geom = geom;
    announced = 0;
    driven_pass = int'(first / geom.period);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (ACTIVE_SETUP + 2) @(posedge clk);

    // the stream, and the reference encoder alongside
    code_pack_start(pack, first, PES, mode);
    before_mask = '0;
    cells = 0;
    stalls_before = space_stalls;
    for (longint step = first; step <= last; step++) begin
      code_active_t active;
      code_row_t row;
      step_entry_t entry;
      active = code_active(geom, step);
      row = (noise >= 0) ? random_row(noise) : code_dp_row(geom, step, dp.ptr, geom.width);
      cells += active.count;
      pack_step(pack, geom, mode, row);
      if (stop_after > 0 && step - first == stop_after) break;
      entry.step = step_t'(step);
      entry.word = row[PES*PTR_W-1:0];
      entry.mask = active.mask[PES-1:0];
      entry.last = (step == last);
      entry.gap  = ($urandom_range(0, 15) == 0);
      pending.push_back(entry);
    end
    wait (pending.size() == 0);
    repeat (3) @(posedge clk);

    // a job aborted in its stream leaves nothing behind for the next one
    if (stop_after > 0) begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      bits = 0;
      return;
    end
    code_pack_end(pack);

    // The store must stop at the first block that finds the index full or too few lanes left
    // for 32 raw records.
    fits = 1;
    lost_block = -1;
    foreach (pack.index[block])
      if (fits && (block == TB_INDEX_DEPTH ||
                   pack.index[block].seg0_lane + BLOCK_MAX_LANES > TOTAL_LANES)) begin
        fits = 0;
        lost_block = block;
      end
    fork
      wait (info_done || tb_overflow);
      repeat (WATCHDOG_CYCLES) @(posedge clk);
    join_any
    disable fork;
    if (!info_done && !tb_overflow) begin
      $error("%s band %0d: the store did not finish its stream in %0d cycles", mode_name[mode],
             geom.width, WATCHDOG_CYCLES);
      $display("TEST %s FAIL watchdog", name);
      $finish;
    end
    @(posedge clk);

    // The lost row is the smallest row of a cell from the lost block's first step on. An
    // overflow early in the stream can report before the last steps have passed the active set.
    repeat (ACTIVE_LATENCY + 4) @(posedge clk);
    want_lost = 65535;
    if (!fits) begin
      for (longint step = first + BLOCK_STEPS * lost_block; step <= last; step++) begin
        code_active_t active;
        int row;
        active = code_active(geom, step);
        if (active.count == 0) continue;
        row = (active.first_row / PES) * (PES << geom.group_log2) + geom.group_pos * PES +
            active.first_row % PES;
        if (row < want_lost) want_lost = row;
      end
      lost_checks++;
    end

    // store contents against the reference, bit for bit
    end_lane   = code_end_lane(pack);
    mismatches = 0;
    checks++;
    if (int'(lost_row) != want_lost) begin
      mismatches++;
      $error("%s band %0d: lost row %0d, expected %0d", mode_name[mode], geom.width, lost_row,
             want_lost);
    end
    if (tb_overflow != !fits) begin
      mismatches++;
      $error("%s band %0d: overflow %0d, the store %s the job", mode_name[mode], geom.width,
             tb_overflow, fits ? "holds" : "cannot hold");
    end else if (!fits) begin
      end_lane = 0;
    end else if (int'(info_end_lane) != end_lane || int'(info_blocks) != pack.index.size() ||
                 longint'(info_first_step) != first) begin
      mismatches++;
      $error("%s band %0d: end lane %0d blocks %0d first step %0d, expected %0d %0d %0d",
             mode_name[mode], geom.width, info_end_lane, info_blocks, info_first_step, end_lane,
             pack.index.size(), first);
    end else begin
      for (int address = 0; address * STORE_LANES < end_lane; address++) begin
        logic [WORD_W-1:0] data;
        read_word(address, data);
        for (int lane = 0; lane < STORE_LANES; lane++) begin
          int index;
          index = address * STORE_LANES + lane;
          if (index < end_lane && data[lane*LANE_W+:LANE_W] != code_lane(pack, index)) begin
            mismatches++;
            if (mismatches <= 5)
              $error(
                  "%s band %0d: lane %0d holds %h, expected %h",
                  mode_name[mode],
                  width,
                  index,
                  data[lane*LANE_W+:LANE_W],
                  code_lane(
                      pack, index
                  )
              );
          end
        end
      end
      foreach (pack.index[block]) begin
        index_entry_t entry;
        read_index(block, entry);
        if (32'(entry) != code_index_word(pack.index[block])) begin
          mismatches++;
          if (mismatches <= 5)
            $error(
                "%s band %0d: index %0d holds %h, expected %h",
                mode_name[mode],
                width,
                block,
                entry,
                code_index_word(
                    pack.index[block]
                )
            );
        end
      end
    end
    if (mismatches > 0) failures++;
    bits = longint'(end_lane) * LANE_W;
    if (fits && space_stalls > stalls_before) behind_fitting++;
    $display(
        "tbcode core %0d %s band %0d PEs %0d: %0d records short, %0d full, %0d raw, %0d steps, %0d cycles without space%s",
        geom.group_pos, mode_name[mode], geom.width, PES, pack.short_records, pack.full_records,
        pack.raw_records, pack.steps, space_stalls - stalls_before, fits ? "" : ", store full");
  endtask

  initial begin
    string mode_list;
    start = 1'b0;
    abort = 1'b0;
    ctx = '0;
    index_req_valid = 1'b0;
    index_req_addr = '0;
    word_req_valid = 1'b0;
    word_req_addr = '0;
    ptr.valid = 1'b0;
    band.valid = 1'b0;
    ptr.last = 1'b0;
    ptr.step = '0;
    ptr.word = '0;
    ptr.mask = '0;
    mode_list = "012";
    void'($value$plusargs("query=%d", query_len));
    void'($value$plusargs("flank=%d", flank));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("group_log2=%d", group_log2));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("abort_after=%d", abort_after));
    void'($value$plusargs("modes=%s", mode_list));
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("random=%d", random_jobs));
    void'($value$plusargs("behind=%d", behind_jobs));
    void'($value$plusargs("shift=%d", shift));
    void'($value$plusargs("zdrop=%d", zdrop));
    void'($value$plusargs("drift=%d", drift));
    void'($value$plusargs("drifting=%d", drifting));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // random geometries and rows instead of the measured pairs
    if (random_jobs > 0 || behind_jobs > 0) mode_list = "";
    for (int trial = 0; trial < random_jobs; trial++) measure_random(trial);
    for (int trial = 0; trial < behind_jobs; trial++) measure_behind(trial);

    // most of these jobs must fit and fall behind the store's word rate
    if (behind_jobs > 0) begin
      checks++;
      $display("tbcode behind: %0d of %0d jobs fit the store and waited for space", behind_fitting,
               behind_jobs);
      if (2 * behind_fitting < behind_jobs) begin
        failures++;
        $error("only %0d of %0d jobs fit the store and fell behind", behind_fitting, behind_jobs);
      end
    end

    for (int n = 0; n < mode_list.len(); n++) begin
      int mode;
      longint bits;
      longint cells;
      longint total_bits;
      longint total_cells;
      string band_text;
      mode = mode_list[n] - "0";
      total_bits = 0;
      total_cells = 0;
      for (int pair = 0; pair < pairs; pair++) begin
        measure_pair(mode, bits, cells);
        total_bits += bits;
        total_cells += cells;
      end
      if (shift == 0) band_text = "";
      else if (drifting != 0) band_text = $sformatf(" shift %0d drift %0d", shift, drift);
      else band_text = $sformatf(" shift %0d", shift);
      if (zdrop > 0) band_text = {band_text, $sformatf(" zdrop %0d", zdrop)};
      $display("tbcode %s band %0d PEs %0d query %0d%s%s: %0d store bits, %0d raw bits, %.1f%%",
               mode_name[mode], width, PES, query_len, (group_log2 > 0) ? $sformatf
               (" group %0d", 1 << group_log2) : "", band_text, total_bits, 4 * total_cells,
               100.0 * total_bits / (4.0 * total_cells));
      checks++;
      if (limit != 0 && 2 * total_bits > 4 * total_cells) begin
        failures++;
        $error("%s band %0d PEs %0d: store above half the raw pointer bits", mode_name[mode],
               width, PES);
      end
    end

    if (lost_checks > 0) $display("%0d jobs overflowed the store, with their lost rows checked", lost_checks);
    if (failures == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %0d of %0d checks", name, failures, checks);
    $finish;
  end

  // The pass controller's step enable follows the initial block, because the random seed
  // of that block, and with it every measured pair, depends on the processes ahead of it.
  always @(posedge clk) begin
    logic enable;
    enable = rst_n && !abort && pending.size() > 0 && !hold && ptr_space && (band_step == 0 ||
        announced >= band_geom.passes || int'(pending[0].step) / band_geom.period < announced);
    if (rst_n && pending.size() > 0 && !hold && !ptr_space) space_stalls++;
    // a store that keeps ptr_space low ends the test
    if (!enable && pending.size() > 0) waiting++;
    else waiting = 0;
    if (waiting > WATCHDOG_CYCLES) begin
      $error("no space for a step in %0d cycles", WATCHDOG_CYCLES);
      $display("TEST %s FAIL watchdog", name);
      $finish;
    end
    hold <= enable && pending[0].gap;
    advance <= enable;
    if (enable) advancing <= pending.pop_front();
    ptr.valid <= advance;
    ptr.step  <= advancing.step;
    ptr.word  <= advancing.word;
    ptr.mask  <= advancing.mask;
    ptr.last  <= advancing.last;
  end

  always @(posedge clk) begin
    band.valid <= 1'b0;
    if (ptr.valid && band_step > 0) driven_pass <= int'(ptr.step) / band_geom.period;
    if (rst_n && band_step > 0 && announced < band_geom.passes &&
        (announced < 2 || driven_pass >= announced - 2)) begin
      band.valid <= 1'b1;
      band.pass  <= pass_t'(announced);
      band.lo    <= band_off_t'(band_geom.pass_lo[announced]);
      announced  <= announced + 1;
    end
  end

endmodule
