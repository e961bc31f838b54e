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
  assign unused_job = ^{job.gap_open, job.gap_extend, job.gap_open_extend, job.matrix,
      job.band_width, job.target_len, job.group_log2, job.first_core, job.group_pos, job.period,
      job.band_step, job.clip_lo, job.clip_hi};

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

  // summaries of the previous core, taken at once because the drop unit holds room for two
  summary_flit_t sum_rx;
  logic          unused_sum_rx;
  assign sum_rx = summary_flit_t'(cw_rx.payload);
  assign unused_sum_rx = ^sum_rx.reserved;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) flit_sum_valid <= 1'b0;
    else flit_sum_valid <= cw_rx.valid && flit_ours && cw_rx.hdr.ftype == FLIT_SUMMARY;
  end

  always_ff @(posedge clk) begin
    if (cw_rx.valid && cw_rx.hdr.ftype == FLIT_SUMMARY) flit_sum <= sum_rx.summary;
  end

  // summaries of this core: each pass's to the next core or as a band event, the last kept
  logic       zdrop_on;
  pass_t      sum_drop_pass;
  logic       sum_last;
  logic       sum_taken;
  logic       sum_done;
  zdrop_sum_t end_sum;
  logic       sum_send;
  zdrop_sum_t sum_held;
  logic       sum_load;
  logic       band_sum_fire;
  assign zdrop_on = job.zdrop != '0;
  assign sum_drop_pass = pass_t'(sum.drop_row >> plan.rows_log2);
  assign sum_last = (sum.pass == job.passes - 1'b1) || (sum.dropped && (sum.pass != sum_drop_pass));
  assign sum_taken = sum_valid && sum_ready;

  // A summary follows the last row flit of its pass. It is loaded only in a cycle in which the
  // send takes whatever it is offered, so an offered flit never changes, and like a row flit it
  // is held until taken, also through an abort.
  assign sum_load = zdrop_on && !plan.last_core && sum_valid && (rows_sent > sum.pass) &&
      !sum_send && cw_tx.ready && !clear && !start;

  always_ff @(posedge clk) begin
    if (!rst_n) sum_send <= 1'b0;
    else if (sum_load) sum_send <= 1'b1;
    else if (cw_tx.ready) sum_send <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (sum_load) sum_held <= sum;
  end

  always_comb begin
    sum_ready = 1'b0;
    if (zdrop_on && !plan.last_core) sum_ready = sum_load;
    else if (zdrop_on) sum_ready = sum_last ? !sum_done : band_sum_fire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) sum_done <= 1'b0;
    else if (sum_taken && sum_last) sum_done <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (sum_taken && sum_last) end_sum <= sum;
  end

  logic unused_end_pass;
  assign unused_end_pass = ^end_sum.pass;

  // The last core's decision of a pass waits here for the pass's summary, and the next one in the
  // band controller. A third cannot come before the event of the first, because the core does
  // not start pass p+2 until it has the event of pass p.
  logic      dec_valid;
  band_off_t dec_lo;
  logic      dec_taken;
  logic      band_needs_dec;
  logic      band_sum_ready;
  assign dec_taken = zdrop_on && band_evt_pending && !dec_valid;
  assign band_needs_dec = adaptive && (sum.pass + pass_t'(2) < job.passes);
  assign band_sum_ready = zdrop_on && plan.last_core && sum_valid && !sum_last &&
      (!band_needs_dec || dec_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) dec_valid <= 1'b0;
    else if (dec_taken) dec_valid <= 1'b1;
    else if (band_sum_fire && band_needs_dec) dec_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (dec_taken) dec_lo <= band_evt_lo;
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

  // end cell of a job with Z above 0, from the last summary of the last core
  logic   end_found;
  score_t end_score;
  qlen_t  end_row;
  tlen_t  end_col;
  always_comb begin
    end_found = end_sum.best_found;
    end_score = end_sum.best_h;
    end_row   = end_sum.best_row;
    end_col   = end_sum.best_col;
    if (!end_sum.dropped && job.mode != MODE_LOCAL) begin
      end_found = end_sum.end_found;
      end_score = end_sum.end_h;
      end_row   = job.query_len - 1'b1;
      end_col   = end_sum.end_col;
    end
  end

  msw_best_reduce u_reduce (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear || start),
      .start           (reduce_start && (!zdrop_on || sum_done)),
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
      .lost_row        (job.score_only ? LOST_ROW_NONE : lost_row),
      .poisoned        (poisoned),
      .zdrop           (zdrop_on),
      .end_found       (end_found),
      .end_score       (end_score),
      .end_row         (end_row),
      .end_col         (end_col),
      .dropped         (end_sum.dropped),
      .drop_row        (end_sum.drop_row),
      .reduce_valid    (reduce_hold),
      .reduce_in       (reduce_in),
      .reduce_taken    (reduce_taken),
      .tx_valid        (reduce_tx_valid),
      .tx_ready        (cw_tx.ready && !row_tx_valid && !sum_send),
      .tx_payload      (reduce_tx),
      .evt_valid       (result_valid),
      .evt             (result_evt),
      .walk_start_valid(walk_start_valid),
      .walk_start      (walk_start),
      .done            (reduce_done)
  );

  // clockwise send: a summary, then rows, then the reduction
  summary_flit_t sum_tx;
  always_comb begin
    sum_tx         = '0;
    sum_tx.summary = sum_held;
  end

  assign cw_tx.valid  = sum_send || row_tx_valid || reduce_tx_valid;
  assign row_tx_ready = cw_tx.ready && !sum_send;
  always_comb begin
    cw_tx.hdr       = '0;
    cw_tx.hdr.ftype = FLIT_REDUCE;
    cw_tx.hdr.dest  = core + 1'b1;
    cw_tx.hdr.slot  = job.slot;
    cw_tx.hdr.epoch = job.epoch;
    cw_tx.payload   = FLIT_PAYLOAD_W'(reduce_tx);
    if (sum_send) begin
      cw_tx.hdr.ftype = FLIT_SUMMARY;
      cw_tx.payload   = FLIT_PAYLOAD_W'(sum_tx);
    end else if (row_tx_valid) begin
      cw_tx.hdr.ftype = FLIT_ROW;
      cw_tx.payload   = FLIT_PAYLOAD_W'(row_tx_flit);
    end
  end

  // events: poison at once, the result at the end
  logic poison_due;
  logic band_due;
  assign poison_due = busy && poisoned && !poison_reported;
  assign band_due = zdrop_on ? band_sum_ready : band_evt_pending;
  assign band_sum_fire = band_sum_ready && !poison_due && !result_valid;
  assign band_evt_taken = zdrop_on ? dec_taken : band_evt_pending && !poison_due && !result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      evt_valid       <= 1'b0;
      poison_reported <= 1'b0;
    end else begin
      evt_valid <= 1'b0;
      if (start) poison_reported <= 1'b0;
      if (poison_due) begin
        evt_valid       <= 1'b1;
        poison_reported <= 1'b1;
      end else if (result_valid || band_due) begin
        evt_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (poison_due) begin
      evt          <= '0;
      evt.kind     <= CORE_EVT_ERROR;
      evt.slot     <= job.slot;
      evt.epoch    <= job.epoch;
      evt.poisoned <= 1'b1;
    end else if (result_valid) begin
      evt <= result_evt;
    end else if (band_due) begin
      evt         <= '0;
      evt.kind    <= CORE_EVT_BAND;
      evt.slot    <= job.slot;
      evt.epoch   <= job.epoch;
      evt.band_lo <= band_evt_lo;
      if (zdrop_on) begin
        evt.band_lo <= band_needs_dec ? dec_lo : band_off_t'(job.band_lo);
        evt.summary <= sum;
      end
    end
  end

endmodule
