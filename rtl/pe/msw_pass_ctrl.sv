module msw_pass_ctrl
  import msw_pkg::*;
  import msw_wave_pkg::*;
#(
    parameter int NUM_CORES = 16,
    parameter int PES = 64
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic                                           job_abort,
    input  job_ctx_t                                       ctx,
    input  core_id_t                                       core_id,
    output logic                                           busy,
    output logic                                           evt_valid,
    output core_evt_t                                      evt,
    input  logic                                           target_ready,
    input  logic                     [                9:0] target_words,
    input  logic                     [               15:0] query_ready,
    output logic                     [               15:0] query_taken,
           msw_sbuf_rd_if.client                           sbuf_rd,
           msw_sbuf_wr_if.client                           sbuf_wr,
    input  spill_count_t                                   spill_commit,
           msw_flit_stream_if.source                       cw_tx,
           msw_flit_stream_if.sink                         cw_rx,
           msw_ptr_if.source                               ptr,
    input  logic                                           band_valid,
    input  band_off_t                                      band_lo_in,
    input  zdrop_sum_t                                     band_sum_in,
           msw_band_if.source                              band,
           msw_band_rd_if.server                           walk_table,
    input  logic                                           tb_overflow,
    input  qlen_t                                          tb_lost_row,
    input  logic                                           ptr_space,
    output logic                                           walk_start_valid,
    output walk_start_t                                    walk_start,
    output logic                     [PERF_PE_COUNT_W-1:0] perf_cells,
    output logic                     [PERF_PE_COUNT_W-1:0] perf_active
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int STEP_SW = STEP_W + 1;
  localparam logic [PES_LOG2:0] PES_COUNT = (PES_LOG2 + 1)'(PES);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_SETUP,
    JOB_PLAN,
    JOB_LOAD,
    JOB_RUN,
    JOB_DRAIN,
    JOB_REDUCE
  } job_state_e;

  job_state_e state;
  job_ctx_t   job;
  logic       clear;
  assign clear = job_abort;
  logic traffic;
  assign busy = (state != JOB_IDLE) || traffic || evt_valid;

  always_ff @(posedge clk) begin
    if (start) job <= ctx;
  end

  // job geometry and step plan
  msw_pass_plan_if plan ();
  logic                   last_core;
  logic signed [STEP_W:0] step_end;
  assign last_core = plan.last_core;
  assign step_end  = plan.step_end;

  msw_pass_plan #(
      .NUM_CORES(NUM_CORES),
      .PES      (PES)
  ) u_plan (
      .clk     (clk),
      .setup   (state == JOB_SETUP),
      .planning(state == JOB_PLAN),
      .job     (job),
      .plan    (plan)
  );

  // step counters for the step issued next (x) and the phases of x+2 and x+1.
  // element e of the row above enters the head at the end of step pT+e-2 together with the
  // target base of element e+1, and element_j is the column of that base.
  logic signed [  STEP_W:0] step;
  logic signed [PERIOD_W:0] phase2;
  logic signed [PERIOD_W:0] phase1;
  pass_t                    pass2;
  pass_t                    pass1;
  col_t                     element_j;
  col_t                     element_pass_j;
  logic signed [PERIOD_W:0] period_last;
  logic signed [PERIOD_W:0] width_phase;
  assign period_last = $signed({1'b0, job.period}) - 1;
  assign width_phase = $signed({1'b0, job.band_width});

  // pass offsets of the adaptive band, and the stall before a pass whose offset is missing
  localparam int BAND_READERS = 6;
  localparam int READ_ISSUE = 0;
  localparam int READ_LOAD = 1;
  localparam int READ_SOURCE = 2;
  localparam int READ_SINK = 3;
  localparam int READ_FETCH = 4;
  localparam int READ_ZDROP = 5;

  logic                         adaptive;
  pass_t                        read_pass         [BAND_READERS];
  logic                         offset_known      [BAND_READERS];
  logic                         read_known        [BAND_READERS];
  band_off_t                    read_lo           [BAND_READERS];
  logic signed [BAND_SHIFT_W:0] read_shift        [BAND_READERS];
  logic                         edge_ready;
  score_t                       source_edge_h;
  score_t                       source_edge_f;
  pass_t                        source_edge_pass;
  logic                         offset_ready;
  logic                         next_offset_known;
  logic signed [BAND_SHIFT_W:0] next_shift;

  // passes of a job with Z above 0 that the relays allow, and the last one that runs
  logic                         zdrop_on;
  logic                         dropped;
  pass_t                        run_passes;
  pass_t                        allowed;
  logic signed [      STEP_W:0] step_limit;
  logic        [          21:0] spill_limit;
  logic                         step_allowed;

  for (genvar reader = 0; reader < BAND_READERS; reader++) begin : gen_known
    assign read_known[reader] = offset_known[reader] &&
        (!zdrop_on || (read_pass[reader] < allowed));
  end

  // the last step of the allowed passes waits for the relay that says whether more follow,
  // except in the job's last pass
  logic last_known;
  assign last_known = dropped || (allowed >= job.passes);
  assign step_allowed = !zdrop_on || (step < step_limit) || (last_known && (step == step_limit));

  assign read_pass[READ_ISSUE] = pass2 + 1'b1;
  assign offset_ready = !((adaptive || zdrop_on) && (phase2 == period_last) &&
      (pass2 + 1'b1 < run_passes) && !next_offset_known);

  always_ff @(posedge clk) begin
    next_offset_known <= read_known[READ_ISSUE];
    next_shift        <= read_shift[READ_ISSUE];
  end

  logic                     rows_ready;
  logic        [PES_LOG2:0] rows_loaded;
  logic        [PES_LOG2:0] edges_loaded;
  logic                     pop_next;
  token_t                   token_next;
  logic                     turn_ready;
  logic                     element_ready;
  logic                     sink_ready;
  logic                     advance_next;
  logic                     advance;
  logic                     pop;
  col_t                     pop_col;
  token_t                   head_token;
  score_t                   head_edge_h;
  score_t                   head_edge_f;
  logic signed [  STEP_W:0] executing_step;
  pass_t                    passes_loaded;
  logic        [       4:0] element_level;
  logic                     element_arriving;
  logic        [       3:0] sink_space;

  assign pop_next = (phase2 >= 0) && (phase2 < width_phase) && (pass2 < run_passes);
  always_comb begin
    token_next = '0;
    if (phase2 >= 0 && pass2 < run_passes) begin
      token_next.in_band = phase2 < width_phase;
      token_next.first   = phase2 == 0;
      token_next.last    = phase2 == width_phase - 1;
      token_next.turn    = (phase2 == 0) && (pass2 != '0);
      token_next.job_end = (phase2 == width_phase - 1) && (pass2 == job.passes - 1'b1);
    end
  end

  // no PE turns to a pass that is not loaded, PE 0 never runs dry, the row out never overflows
  assign turn_ready = !((phase1 == 0) && (pass1 != '0) && (pass1 < run_passes)) ||
      (passes_loaded > pass1);
  assign element_ready = !pop_next ||
      (6'(element_level) + 6'(element_arriving) > 6'(advance && pop));
  assign sink_ready = sink_space >= 4'd3;
  assign advance_next = !clear && (state == JOB_RUN) && (step <= step_end) && turn_ready &&
      element_ready && sink_ready && rows_ready && ptr_space && offset_ready && edge_ready &&
      step_allowed;

  // after a left shift PE 0's last step of a pass reads one cell past the band, from the spill row
  assign edge_ready = !(adaptive && plan.first_core && (phase1 == width_phase - 1) && (pass1 != '0) &&
      (pass1 < run_passes) && (source_edge_pass != pass1));

  // the first pass loads one row a cycle while the core already runs. PE k reads its row
  // LOAD_MARGIN steps ahead of its first cell, which lies at least k steps after the core's
  // first cell counted from its first row with cells, and its edge base LOAD_MARGIN steps
  // ahead of step 2k + W - 1, where the edge bases may be written later than the rows. The
  // steps are held one cycle ahead of both loads.
  logic rows_all;
  logic edges_all;
  assign rows_all  = (rows_loaded == PES_COUNT);
  assign edges_all = (edges_loaded == PES_COUNT);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rows_ready <= 1'b0;
    end else begin
      rows_ready <= (passes_loaded != '0) || (plan.load_gated && (rows_all ||
          (step + 1 < plan.load_gate_step + STEP_SW'($signed({1'b0, rows_loaded})))) &&
          (edges_all ||
           (step + 1 < plan.edge_gate_step + STEP_SW'($signed({1'b0, edges_loaded, 1'b0})))));
    end
  end

  function automatic logic signed [PERIOD_W:0] phase_step(input logic signed [PERIOD_W:0] phase,
                                                          input logic signed [PERIOD_W:0] last);
    return (phase == last) ? '0 : phase + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (state == JOB_PLAN) begin
      step           <= plan.step_begin;
      phase2         <= (PERIOD_W + 1)'(plan.step_begin + STEP_SW'(2));
      phase1         <= (PERIOD_W + 1)'(plan.step_begin + STEP_SW'(1));
      pass2          <= '0;
      pass1          <= '0;
      element_pass_j <= plan.core_row + plan.band_lo;
      element_j      <= plan.core_row + plan.band_lo + col_t'(plan.step_begin + STEP_SW'(2));
    end else if (advance_next) begin
      step   <= step + 1'b1;
      phase2 <= phase_step(phase2, period_last);
      phase1 <= phase_step(phase1, period_last);
      if (phase2 == period_last) begin
        element_pass_j <= element_pass_j + (col_t'(1) <<< plan.rows_log2) + col_t'(next_shift);
        element_j      <= element_pass_j + (col_t'(1) <<< plan.rows_log2) + col_t'(next_shift);
      end else begin
        element_j <= element_j + 1'b1;
      end
      if (phase2 == period_last) pass2 <= pass2 + 1'b1;
      if (phase1 == period_last) pass1 <= pass1 + 1'b1;
    end
  end

  // registered controls of the executing step
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      advance <= 1'b0;
      pop     <= 1'b0;
    end else begin
      advance <= advance_next;
      pop     <= advance_next && pop_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_next) begin
      pop_col    <= element_j;
      head_token <= token_next;
      if (plan.first_core && pass1 == '0) begin
        head_edge_h <= plan.edge_h;
        head_edge_f <= SCORE_NEG_INF;
      end else if (plan.first_core && adaptive && pass1 == source_edge_pass) begin
        head_edge_h <= source_edge_h;
        head_edge_f <= source_edge_f;
      end else begin
        head_edge_h <= SCORE_NEG_INF;
        head_edge_f <= SCORE_NEG_INF;
      end
      executing_step <= step;
    end
  end

  // lane array
  score_t                      head_h;
  score_t                      head_f;
  wave_col_t                   head_col;
  logic                        load_valid;
  logic                        load_active;
  logic        [ PES_LOG2-1:0] load_index;
  row_load_t                   load_data;
  logic                        load_ready;
  logic                        tail_valid;
  wave_cell_t                  tail_cell;
  token_t                      tail_token;
  logic        [PES*PTR_W-1:0] ptr_word;
  logic        [      PES-1:0] ptr_mask;
  logic                        best_valid;
  pe_best_t                    best;
  logic        [ PES_LOG2-1:0] best_index;
  row_best_t                   row_best;
  logic        [ PES_LOG2-1:0] row_pe;
  logic                        row_step_valid;
  logic signed [     STEP_W:0] row_step;

  msw_lane_array #(
      .PES(PES)
  ) u_lanes (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance_next   (advance_next),
      .init           (state == JOB_PLAN),
      .init_step      (plan.step_begin),
      .band_width     (job.band_width),
      .mode           (job.mode),
      .zdrop          (zdrop_on),
      .step           (executing_step),
      .stop           (dropped),
      .stop_pass      (!run_passes[0]),
      .stop_all       (dropped && (state == JOB_DRAIN || state == JOB_REDUCE)),
      .gap_open_extend(job.gap_open_extend),
      .gap_extend     (job.gap_extend),
      .head_token     (head_token),
      .head_h         (head_h),
      .head_f         (head_f),
      .head_col       (head_col),
      .head_edge_h    (head_edge_h),
      .head_edge_f    (head_edge_f),
      .load_valid     (load_valid),
      .load_active    (load_active),
      .load_index     (load_index),
      .load_data      (load_data),
      .load_ready     (load_ready),
      .tail_valid     (tail_valid),
      .tail_cell      (tail_cell),
      .tail_token     (tail_token),
      .ptr_word       (ptr_word),
      .ptr_mask       (ptr_mask),
      .best_valid     (best_valid),
      .best           (best),
      .best_index     (best_index),
      .row_best       (row_best),
      .row_pe         (row_pe),
      .row_step_valid (row_step_valid),
      .row_step       (row_step),
      .perf_cells     (perf_cells),
      .perf_active    (perf_active)
  );

  // best row cells, decisions and offsets
  logic        band_offset_valid;
  logic        row_cell_valid;
  pass_t       row_cell_pass;
  band_width_t row_cell_step;
  logic        band_evt_pending;
  band_off_t   band_evt_lo;
  logic        band_evt_taken;
  band_off_t   best_lo;

  msw_band_ctrl #(
      .PES    (PES),
      .READERS(BAND_READERS)
  ) u_band (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .clear        (clear),
      .mode         (job.mode),
      .band_lo_start(job.band_lo),
      .width        (job.band_width),
      .passes       (job.passes),
      .band_step    (job.band_step),
      .clip_lo      (job.clip_lo),
      .clip_hi      (job.clip_hi),
      .last_core    (last_core),
      .adaptive     (adaptive),
      .cell_valid   (row_cell_valid),
      .cell_pass    (row_cell_pass),
      .cell_step    (row_cell_step),
      .cell_computed(ptr_mask[PES-1]),
      .cell_h       (tail_cell.h),
      .evt_pending  (band_evt_pending),
      .evt_lo       (band_evt_lo),
      .evt_taken    (band_evt_taken),
      .band_valid   (band_offset_valid),
      .band_lo      (band_lo_in),
      .read_pass    (read_pass),
      .read_known   (offset_known),
      .read_lo      (read_lo),
      .read_shift   (read_shift),
      .table_read   (adaptive && state == JOB_DRAIN && best.valid),
      .table_pass   (best.pass),
      .table_lo     (best_lo),
      .band         (band),
      .walk_table   (walk_table)
  );

  // pointer words, one a step
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ptr.valid <= 1'b0;
    end else begin
      ptr.valid <= advance && !job.score_only && (executing_step >= 0);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ptr.step <= step_t'(executing_step);
      ptr.last <= (executing_step == step_end) || (dropped && (executing_step == step_limit));
    end
  end
  assign ptr.word = ptr_word;
  assign ptr.mask = ptr_mask;

  // shared buffer reads, tagged by requester and job
  msw_sbuf_rd_if source_rd ();
  msw_sbuf_rd_if load_rd ();
  logic tag_valid;
  logic read_hold;

  msw_pass_read u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .source   (source_rd),
      .load     (load_rd),
      .sbuf_rd  (sbuf_rd),
      .tag_valid(tag_valid),
      .read_hold(read_hold)
  );

  // PE 0's stream and the pass load, the spill read of a job with Z above 0 kept to its passes
  logic [21:0] spill_run;
  logic [21:0] source_spill_total;
  always_ff @(posedge clk) begin
    spill_run <= (spill_limit < plan.spill_total) ? spill_limit : plan.spill_total;
  end
  assign source_spill_total = zdrop_on ? spill_run : plan.spill_total;

  logic  ring_valid;
  logic  ring_ready;
  logic  source_poisoned;
  logic  load_poisoned;
  pass_t load_pass;
  pass_t source_pass;
  pass_t fetch_pass;
  pass_t sink_head_pass;

  msw_row_source u_source (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear || start),
      .enable          (state == JOB_RUN || state == JOB_LOAD || state == JOB_DRAIN),
      .first_core      (plan.first_core),
      .mode            (job.mode),
      .gap_extend      (job.gap_extend),
      .target_len      (job.target_len),
      .region_base     (plan.region_base),
      .boundary_col    (plan.boundary_col),
      .boundary_count  (plan.boundary_count),
      .boundary_gap_h  (plan.boundary_h),
      .spill_total     (source_spill_total),
      .band_width      (job.band_width),
      .ring_first_step (plan.ring_first_step),
      .adaptive        (adaptive),
      .rows_log2       (plan.rows_log2),
      .passes          (job.passes),
      .column_pass_h   (plan.column_pass_h),
      .column_pass_step(plan.column_pass_step),
      .band_pass       (source_pass),
      .fetch_pass      (fetch_pass),
      .fetch_known     (read_known[READ_FETCH]),
      .fetch_lo        (read_lo[READ_FETCH]),
      .fetch_shift     (read_shift[READ_FETCH]),
      .band_known      (read_known[READ_SOURCE]),
      .band_lo         (read_lo[READ_SOURCE]),
      .band_shift      (read_shift[READ_SOURCE]),
      .edge_h          (source_edge_h),
      .edge_f          (source_edge_f),
      .edge_pass       (source_edge_pass),
      .target_ready    (target_ready),
      .target_words    (target_words),
      .spill_commit    (spill_commit),
      .rd_req_valid    (source_rd.req_valid),
      .rd_req_ready    (source_rd.req_ready),
      .rd_req_addr     (source_rd.req_addr),
      .rd_rsp_valid    (source_rd.rsp_valid),
      .rd_rsp_data     (source_rd.rsp_data),
      .rd_rsp_poison   (source_rd.rsp_poison),
      .ring_valid      (ring_valid),
      .ring_ready      (ring_ready),
      .ring_row        (cw_rx.payload),
      .advance         (advance),
      .pop             (pop),
      .pop_col         (pop_col),
      .level           (element_level),
      .arriving        (element_arriving),
      .head_h          (head_h),
      .head_f          (head_f),
      .head_col        (head_col),
      .poisoned        (source_poisoned)
  );

  msw_pass_load #(
      .PES(PES)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear || start),
      .enable(state == JOB_LOAD),
      .mode(job.mode),
      .gap_extend(job.gap_extend),
      .matrix(job.matrix),
      .query_len(job.query_len),
      .target_len(job.target_len),
      .passes(job.passes),
      .band_width(job.band_width),
      .band_step(job.band_step),
      .load_pass(load_pass),
      .next_known(read_known[READ_LOAD]),
      .next_shift(read_shift[READ_LOAD]),
      .region_base(plan.region_base),
      .group_rows_log2(plan.rows_log2),
      .core_row(plan.core_row),
      .last_row(plan.last_row),
      .edge_col(plan.edge_col),
      .column_h(plan.column_h),
      .column_h_pass_step(plan.column_pass_step),
      .target_ready(target_ready),
      .target_words(target_words),
      .query_ready(query_ready),
      .query_taken(query_taken),
      .rd_req_valid(load_rd.req_valid),
      .rd_req_ready(load_rd.req_ready),
      .rd_req_addr(load_rd.req_addr),
      .rd_rsp_valid(load_rd.rsp_valid),
      .rd_rsp_data(load_rd.rsp_data),
      .rd_rsp_poison(load_rd.rsp_poison),
      .load_valid(load_valid),
      .load_active(load_active),
      .load_index(load_index),
      .load_data(load_data),
      .load_ready(load_ready),
      .passes_loaded(passes_loaded),
      .rows_loaded(rows_loaded),
      .edges_loaded(edges_loaded),
      .poisoned(load_poisoned)
  );

  assign read_pass[READ_LOAD]   = load_pass + 1'b1;
  assign read_pass[READ_SOURCE] = source_pass;
  assign read_pass[READ_FETCH]  = fetch_pass;
  assign read_pass[READ_SINK]   = sink_head_pass + 1'b1;

  // spill steps written for the row at the sink's head, from the next pass's shift. the spill
  // row of a dropped job's last pass is written whole, since no pass reads it.
  pass_t       range_pass;
  logic        range_known;
  band_width_t range_last;
  logic        range_unread;
  assign range_unread = dropped && (sink_head_pass + 1'b1 >= run_passes);

  always_ff @(posedge clk) begin
    range_pass <= sink_head_pass;
    range_known <= read_known[READ_SINK] || range_unread;
    range_last  <= (read_shift[READ_SINK] < 0 && !range_unread) ?
        job.band_width + band_width_t'(read_shift[READ_SINK]) : job.band_width - 1'b1;
  end

  // rows out: ring flits or the spill row
  logic      sink_filled;
  logic      sink_idle;
  pass_t     sink_rows_sent;
  logic      row_tx_valid;
  logic      row_tx_ready;
  row_flit_t row_tx_flit;

  msw_row_sink u_sink (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear || start),
      .enable        (state == JOB_LOAD || state == JOB_RUN || state == JOB_DRAIN),
      .last_core     (last_core),
      .band_width    (job.band_width),
      .passes        (job.passes),
      .region_base   (plan.region_base),
      .first_step    ((BAND_W_W + 1)'(plan.step_begin - STEP_SW'(2 * (PES - 1)))),
      .tail_valid    (tail_valid),
      .tail_cell     (tail_cell),
      .tail_token    (tail_token),
      .row_cell_valid(row_cell_valid),
      .row_cell_pass (row_cell_pass),
      .row_cell_step (row_cell_step),
      .adaptive      (adaptive),
      .head_pass     (sink_head_pass),
      .range_pass    (range_pass),
      .range_known   (range_known),
      .range_last    (range_last),
      .range_free    (job.band_width - band_width_t'(job.band_step)),
      .space         (sink_space),
      .filled        (sink_filled),
      .idle          (sink_idle),
      .rows_sent     (sink_rows_sent),
      .row_valid     (row_tx_valid),
      .row_ready     (row_tx_ready),
      .row_flit      (row_tx_flit),
      .wr_req_valid  (sbuf_wr.req_valid),
      .wr_req_ready  (sbuf_wr.req_ready),
      .wr_req_addr   (sbuf_wr.req_addr),
      .wr_req_data   (sbuf_wr.req_data),
      .wr_req_lanes  (sbuf_wr.req_lanes)
  );
  assign sbuf_wr.req_spill = 1'b1;

  // z-drop: the relay rule and the drop unit
  logic       zd_sum_valid;
  logic       zd_sum_ready;
  zdrop_sum_t zd_sum;
  logic       flit_sum_valid;
  zdrop_sum_t flit_sum;
  logic       zd_busy;

  msw_pass_zdrop #(
      .PES(PES)
  ) u_zdrop (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .clear         (clear),
      .start_zdrop   (ctx.zdrop),
      .start_passes  (ctx.passes),
      .setup         (state == JOB_SETUP),
      .mode          (job.mode),
      .gap_extend    (job.gap_extend),
      .zdrop         (job.zdrop),
      .query_len     (job.query_len),
      .target_len    (job.target_len),
      .band_width    (job.band_width),
      .passes        (job.passes),
      .period        (job.period),
      .group_log2    (job.group_log2),
      .group_pos     (job.group_pos),
      .first_core    (plan.first_core),
      .band_valid    (band_valid),
      .band_sum      (band_sum_in),
      .flit_sum_valid(flit_sum_valid),
      .flit_sum      (flit_sum),
      .row_best      (row_best),
      .row_pe        (row_pe),
      .row_step_valid(row_step_valid),
      .row_step      (row_step),
      .offset_pass   (read_pass[READ_ZDROP]),
      .offset_lo     (read_lo[READ_ZDROP]),
      .sum_valid     (zd_sum_valid),
      .sum_ready     (zd_sum_ready),
      .sum           (zd_sum),
      .zdrop_on      (zdrop_on),
      .offset_valid  (band_offset_valid),
      .dropped       (dropped),
      .run_passes    (run_passes),
      .allowed       (allowed),
      .step_limit    (step_limit),
      .spill_limit   (spill_limit),
      .busy          (zd_busy)
  );

  // best cell, events and clockwise send

  logic reduce_start;
  logic reduce_done;
  logic poisoned;
  assign poisoned = source_poisoned || load_poisoned;

  msw_pass_result #(
      .PES(PES)
  ) u_result (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .start           (start),
      .active          (state != JOB_IDLE),
      .drain           (state == JOB_DRAIN),
      .reduce_start    (reduce_start),
      .busy            (busy),
      .job             (job),
      .core_id         (core_id),
      .plan            (plan),
      .adaptive        (adaptive),
      .best            (best),
      .best_index      (best_index),
      .best_lo         (best_lo),
      .poisoned        (poisoned),
      .tb_overflow     (tb_overflow),
      .lost_row        (tb_lost_row),
      .sum_valid       (zd_sum_valid),
      .sum_ready       (zd_sum_ready),
      .sum             (zd_sum),
      .rows_sent       (sink_rows_sent),
      .flit_sum_valid  (flit_sum_valid),
      .flit_sum        (flit_sum),
      .cw_rx           (cw_rx),
      .cw_tx           (cw_tx),
      .ring_valid      (ring_valid),
      .ring_ready      (ring_ready),
      .row_tx_valid    (row_tx_valid),
      .row_tx_ready    (row_tx_ready),
      .row_tx_flit     (row_tx_flit),
      .band_evt_pending(band_evt_pending),
      .band_evt_lo     (band_evt_lo),
      .band_evt_taken  (band_evt_taken),
      .evt_valid       (evt_valid),
      .evt             (evt),
      .walk_start_valid(walk_start_valid),
      .walk_start      (walk_start),
      .reduce_done     (reduce_done)
  );

  // stopped jobs wait for their reads, writes and flits to leave
  logic [5:0] writes_open;
  always_ff @(posedge clk) begin
    if (!rst_n) writes_open <= '0;
    else writes_open <= writes_open + 6'(sbuf_wr.req_valid && sbuf_wr.req_ready) - 6'(sbuf_wr.ack);
  end
  assign traffic = tag_valid || read_hold || sbuf_wr.req_valid || (writes_open != '0) ||
      cw_tx.valid;

  // job sequence
  logic last_step_done;
  assign last_step_done = advance && ((executing_step == step_end) ||
      (dropped && (executing_step == step_limit)));
  assign reduce_start = (state == JOB_REDUCE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= JOB_IDLE;
    end else if (clear) begin
      state <= JOB_IDLE;
    end else begin
      case (state)
        JOB_IDLE: begin
          if (start) state <= JOB_SETUP;
        end
        JOB_SETUP: state <= JOB_PLAN;
        JOB_PLAN:  state <= JOB_LOAD;
        JOB_LOAD: begin
          if ((passes_loaded != '0 || rows_loaded != '0) && sink_filled) state <= JOB_RUN;
        end
        JOB_RUN: begin
          if (last_step_done) state <= JOB_DRAIN;
        end
        JOB_DRAIN: begin
          if (sink_idle && best_valid && !advance && !zd_busy) state <= JOB_REDUCE;
        end
        JOB_REDUCE: begin
          if (reduce_done) state <= JOB_IDLE;
        end
        default:   state <= JOB_IDLE;
      endcase
    end
  end

endmodule
