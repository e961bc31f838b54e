module msw_pass_result
  import msw_pkg::*;
  import msw_wave_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       start,
    input  logic                                       active,
    input  logic                                       drain,
    input  logic                                       reduce_start,
    input  logic                                       busy,
    input  job_ctx_t                                   job,
    input  core_id_t                                   core_id,
           msw_pass_plan_if.user                       plan,
    input  logic                                       adaptive,
    input  pe_best_t                                   best,
    input  logic                     [$clog2(PES)-1:0] best_index,
    input  band_off_t                                  best_lo,
    input  logic                                       poisoned,
    input  logic                                       tb_overflow,
    input  qlen_t                                      lost_row,
    input  logic                                       sum_valid,
    output logic                                       sum_ready,
    input  zdrop_sum_t                                 sum,
    input  pass_t                                      rows_sent,
    output logic                                       flit_sum_valid,
    output zdrop_sum_t                                 flit_sum,
           msw_flit_stream_if.sink                     cw_rx,
           msw_flit_stream_if.source                   cw_tx,
    output logic                                       ring_valid,
    input  logic                                       ring_ready,
    input  logic                                       row_tx_valid,
    output logic                                       row_tx_ready,
    input  row_flit_t                                  row_tx_flit,
    input  logic                                       band_evt_pending,
    input  band_off_t                                  band_evt_lo,
    output logic                                       band_evt_taken,
    output logic                                       evt_valid,
    output core_evt_t                                  evt,
    output logic                                       walk_start_valid,
    output walk_start_t                                walk_start,
    output logic                                       reduce_done
);

  core_id_t core;
  logic     unused_best_lo_sign;
  logic     unused_job;
  assign unused_best_lo_sign = best_lo[BAND_OFF_W-1];
  assign unused_job = ^{job.gap_open, job.gap_extend, job.gap_open_extend, job.matrix, job.band_lo,
      job.band_width, job.query_len, job.target_len, job.group_log2, job.first_core, job.group_pos,
      job.period, job.passes, job.band_step, job.clip_lo, job.clip_hi, job.zdrop};

  always_ff @(posedge clk) begin
    if (start) core <= core_id;
  end

  // clockwise receive: rows to the row source, the reduction to its holder
  logic         flit_ours;
  logic         reduce_hold;
  reduce_flit_t reduce_in;
  logic         reduce_taken;
  assign flit_ours  = active && (cw_rx.hdr.slot == job.slot) && (cw_rx.hdr.epoch == job.epoch);
  assign ring_valid = cw_rx.valid && flit_ours && cw_rx.hdr.ftype == FLIT_ROW;
  always_comb begin
    cw_rx.ready = rst_n;
    if (flit_ours && cw_rx.hdr.ftype == FLIT_ROW) cw_rx.ready = ring_ready;
    if (flit_ours && cw_rx.hdr.ftype == FLIT_REDUCE) cw_rx.ready = rst_n && !reduce_hold;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) reduce_hold <= 1'b0;
    else if (cw_rx.valid && cw_rx.ready && flit_ours && cw_rx.hdr.ftype == FLIT_REDUCE)
      reduce_hold <= 1'b1;
    else if (reduce_taken) reduce_hold <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (cw_rx.valid && cw_rx.ready && cw_rx.hdr.ftype == FLIT_REDUCE) reduce_in <= cw_rx.payload;
  end

  // group best cell
  logic         reduce_tx_valid;
  reduce_flit_t reduce_tx;
  logic         result_valid;
  core_evt_t    result_evt;
  qlen_t        best_row;
  tlen_t        best_col;
  logic         poison_reported;

  always_ff @(posedge clk) begin
    if (drain) begin
      best_row <= qlen_t'((row_t'(best.pass) <<< plan.rows_log2) + plan.core_row +
                          row_t'(best_index));
      best_col <= tlen_t'((row_t'(best.pass) <<< plan.rows_log2) + plan.core_row +
                          row_t'(best_index) + (adaptive ? row_t'(best_lo) : plan.band_lo) +
                          row_t'(best.step));
    end
  end

  msw_best_reduce u_reduce (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear || start),
      .start           (reduce_start),
      .first_position  (plan.first_core),
      .last_position   (plan.last_core),
      .mode            (job.mode),
      .score_only      (job.score_only),
      .slot            (job.slot),
      .epoch           (job.epoch),
      .found           (best.valid),
      .score           (best.score),
      .row             (best_row),
      .col             (best_col),
      .tb_overflow     (tb_overflow && !job.score_only),
      .poisoned        (poisoned),
      .reduce_valid    (reduce_hold),
      .reduce_in       (reduce_in),
      .reduce_taken    (reduce_taken),
      .tx_valid        (reduce_tx_valid),
      .tx_ready        (cw_tx.ready && !row_tx_valid),
      .tx_payload      (reduce_tx),
      .evt_valid       (result_valid),
      .evt             (result_evt),
      .walk_start_valid(walk_start_valid),
      .walk_start      (walk_start),
      .done            (reduce_done)
  );

  // clockwise send
  assign cw_tx.valid  = row_tx_valid || reduce_tx_valid;
  assign row_tx_ready = cw_tx.ready;
  always_comb begin
    cw_tx.hdr       = '0;
    cw_tx.hdr.ftype = row_tx_valid ? FLIT_ROW : FLIT_REDUCE;
    cw_tx.hdr.dest  = core + 1'b1;
    cw_tx.hdr.slot  = job.slot;
    cw_tx.hdr.epoch = job.epoch;
    cw_tx.payload   = row_tx_valid ? FLIT_PAYLOAD_W'(row_tx_flit) : FLIT_PAYLOAD_W'(reduce_tx);
  end

  // events: poison at once, the result at the end
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      evt_valid       <= 1'b0;
      poison_reported <= 1'b0;
    end else begin
      evt_valid <= 1'b0;
      if (start) poison_reported <= 1'b0;
      if (busy && poisoned && !poison_reported) begin
        evt_valid       <= 1'b1;
        poison_reported <= 1'b1;
      end else if (result_valid || band_evt_pending) begin
        evt_valid <= 1'b1;
      end
    end
  end

  assign band_evt_taken = band_evt_pending && !(busy && poisoned && !poison_reported) &&
      !result_valid;

  always_ff @(posedge clk) begin
    if (busy && poisoned && !poison_reported) begin
      evt          <= '0;
      evt.kind     <= CORE_EVT_ERROR;
      evt.slot     <= job.slot;
      evt.epoch    <= job.epoch;
      evt.poisoned <= 1'b1;
    end else if (result_valid) begin
      evt <= result_evt;
    end else if (band_evt_pending) begin
      evt         <= '0;
      evt.kind    <= CORE_EVT_BAND;
      evt.slot    <= job.slot;
      evt.epoch   <= job.epoch;
      evt.band_lo <= band_evt_lo;
    end
  end

  // z-drop summaries
  logic unused_zdrop;
  assign unused_zdrop = ^{lost_row, sum_valid, sum, rows_sent};
  assign sum_ready = 1'b1;
  assign flit_sum_valid = 1'b0;
  assign flit_sum = '0;

endmodule
