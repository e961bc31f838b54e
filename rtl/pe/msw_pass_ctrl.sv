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
    input  logic                                           tb_done,
    output logic                                           walk_start_valid,
    output walk_start_t                                    walk_start,
    output logic                     [PERF_PE_COUNT_W-1:0] perf_cells,
    output logic                     [PERF_PE_COUNT_W-1:0] perf_active
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int STEP_SW = STEP_W + 1;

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
  logic last_core;
  assign last_core = plan.last_core;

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

  // pass offsets of the adaptive band
  localparam int BAND_READERS = 6;
  localparam int READ_ISSUE = 0;
  localparam int READ_LOAD = 1;
  localparam int READ_SOURCE = 2;
  localparam int READ_SINK = 3;
  localparam int READ_FETCH = 4;
  localparam int READ_ZDROP = 5;

  logic                         adaptive;
  pass_t                        read_pass        [BAND_READERS];
  logic                         offset_known     [BAND_READERS];
  logic                         read_known       [BAND_READERS];
  band_off_t                    read_lo          [BAND_READERS];
  logic signed [BAND_SHIFT_W:0] read_shift       [BAND_READERS];
  score_t                       source_edge_h;
  score_t                       source_edge_f;
  pass_t                        source_edge_pass;

  // passes of a job with Z above 0 that the relays allow, and the last one that runs
  logic                         zdrop_on;
  logic                         dropped;
  pass_t                        run_passes;
  pass_t                        allowed;
  logic signed [      STEP_W:0] step_limit;
  logic        [          21:0] spill_limit;

  for (genvar reader = 0; reader < BAND_READERS; reader++) begin : gen_known
    assign read_known[reader] = offset_known[reader] &&
        (!zdrop_on || (read_pass[reader] < allowed));
  end

  // step sequence
  logic                     advance_next;
  logic                     advance;
  logic                     pop;
  col_t                     pop_col;
  token_t                   head_token;
  score_t                   head_edge_h;
  score_t                   head_edge_f;
  logic signed [  STEP_W:0] executing_step;
  pass_t                    issue_pass;
  pass_t                    passes_loaded;
  logic        [PES_LOG2:0] rows_loaded;
  logic        [PES_LOG2:0] edges_loaded;
  logic        [       4:0] element_level;
  logic                     element_arriving;
  logic        [       3:0] sink_space;
  logic                     last_step_done;
  assign read_pass[READ_ISSUE] = issue_pass;

  msw_pass_step #(
      .PES(PES)
  ) u_step (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .planning        (state == JOB_PLAN),
      .running         (state == JOB_RUN),
      .period          (job.period),
      .band_width      (job.band_width),
      .passes          (job.passes),
      .score_only      (job.score_only),
      .plan            (plan),
      .adaptive        (adaptive),
      .zdrop_on        (zdrop_on),
      .dropped         (dropped),
      .run_passes      (run_passes),
      .allowed         (allowed),
      .step_limit      (step_limit),
      .issue_pass      (issue_pass),
      .issue_known     (read_known[READ_ISSUE]),
      .issue_shift     (read_shift[READ_ISSUE]),
      .source_edge_h   (source_edge_h),
      .source_edge_f   (source_edge_f),
      .source_edge_pass(source_edge_pass),
      .passes_loaded   (passes_loaded),
      .rows_loaded     (rows_loaded),
      .edges_loaded    (edges_loaded),
      .element_level   (element_level),
      .element_arriving(element_arriving),
      .sink_space      (sink_space),
      .ptr_space       (ptr_space),
      .advance_next    (advance_next),
      .advance         (advance),
      .pop             (pop),
      .pop_col         (pop_col),
      .head_token      (head_token),
      .head_edge_h     (head_edge_h),
      .head_edge_f     (head_edge_f),
      .executing_step  (executing_step),
      .last_step_done  (last_step_done),
      .ptr_valid       (ptr.valid),
      .ptr_step        (ptr.step),
      .ptr_last        (ptr.last)
  );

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
          if (sink_idle && best_valid && !advance && !zd_busy && (job.score_only || tb_done))
            state <= JOB_REDUCE;
        end
        JOB_REDUCE: begin
          if (reduce_done) state <= JOB_IDLE;
        end
        default:   state <= JOB_IDLE;
      endcase
    end
  end

endmodule
