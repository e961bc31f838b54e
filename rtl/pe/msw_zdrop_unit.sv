module msw_zdrop_unit
  import msw_pkg::*;
#(
    parameter int PES = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          clear,
    input  mode_e                         mode,
    input  penalty_t                      gap_extend,
    input  zdrop_t                        zdrop,
    input  qlen_t                         query_len,
    input  tlen_t                         target_len,
    input  band_width_t                   band_width,
    input  pass_t                         passes,
    input  period_t                       period,
    input  logic        [            2:0] group_log2,
    input  core_id_t                      group_pos,
    input  row_best_t                     row_best,
    input  logic        [$clog2(PES)-1:0] row_pe,
    input  logic                          step_valid,
    input  logic signed [       STEP_W:0] step,
    output pass_t                         offset_pass,
    input  band_off_t                     offset_lo,
    input  logic                          sum_in_valid,
    input  zdrop_sum_t                    sum_in,
    output logic                          sum_out_valid,
    input  logic                          sum_out_ready,
    output zdrop_sum_t                    sum_out,
    output logic                          busy
);

  localparam int PES_LOG2 = $clog2(PES);
  localparam int QUEUE_DEPTH = 2 * PES;
  localparam int STEP_SW = STEP_W + 1;
  localparam int BAND_STEP_W = $clog2(MAX_BAND_WIDTH);
  localparam int ROW_W = QLEN_W + 1;
  localparam int DIAG_W = BAND_OFF_W + 1;
  localparam int DISTANCE_W = 16;
  localparam int HALF_W = DISTANCE_W / 2;
  localparam int PRODUCT_W = PENALTY_W + DISTANCE_W;
  localparam int SLACK_W = SCORE_W + 2;
  localparam int TEST_W = PRODUCT_W + 2;

  typedef logic [ROW_W-1:0] row_num_t;
  typedef logic signed [DIAG_W-1:0] diag_t;
  typedef logic signed [STEP_SW-1:0] core_step_t;

  typedef struct packed {
    logic                   parity;
    score_t                 h;
    logic [BAND_STEP_W-1:0] step;
    logic [PES_LOG2-1:0]    pe;
  } entry_t;

  typedef struct packed {
    logic     found;
    score_t   h;
    row_num_t row;
    tlen_t    col;
  } cell_t;

  typedef enum logic [1:0] {
    ZD_IDLE,
    ZD_SETUP,
    ZD_WAIT,
    ZD_ROWS
  } zd_state_e;

  zd_state_e state;
  logic      first_core;
  logic      global_mode;
  assign first_core  = group_pos == '0;
  assign global_mode = mode == MODE_GLOBAL;

  // job geometry
  logic     [         4:0] rows_log2;
  row_num_t                pass_rows;
  qlen_t                   last_row;
  pass_t                   last_pass;
  logic                    last_in_core;
  logic     [PES_LOG2-1:0] last_pe;
  tlen_t                   last_col;
  assign rows_log2 = 5'(PES_LOG2) + 5'(group_log2);
  assign last_row  = query_len - 1'b1;

  always_ff @(posedge clk) begin
    if (state == ZD_SETUP) begin
      pass_rows <= row_num_t'(1) << rows_log2;
      last_pass <= pass_t'(last_row >> rows_log2);
      last_in_core <= core_id_t'((last_row & ((qlen_t'(1) << rows_log2) - 1'b1)) >> PES_LOG2) ==
          group_pos;
      last_pe <= last_row[PES_LOG2-1:0];
      last_col <= target_len - 1'b1;
    end
  end

  // pass ends on the row stream, at the last band step of the core's last PE
  pass_t      in_pass;
  core_step_t in_end;
  core_step_t in_end_next;
  logic       at_end;
  logic       beyond;
  logic       running;
  assign running = (state == ZD_WAIT) || (state == ZD_ROWS);
  assign at_end  = running && step_valid && (in_pass < passes) && (step >= in_end);
  assign beyond  = step > in_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pass <= '0;
    end else if (state == ZD_SETUP) begin
      in_pass <= '0;
      in_end <= core_step_t'(2 * (PES - 1) - 1) + core_step_t'(band_width);
      in_end_next <= core_step_t'(2 * (PES - 1) - 1) + core_step_t'(band_width) +
          core_step_t'(period);
    end else if (at_end) begin
      in_pass     <= in_pass + 1'b1;
      in_end      <= in_end_next;
      in_end_next <= in_end_next + core_step_t'(period);
    end
  end

  // entry register in front of the queue
  logic   entry_push;
  logic   entry_close;
  entry_t entry;
  pass_t  entry_pass;
  score_t entry_end_h;
  logic   flush;
  assign flush = clear || start;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_push  <= 1'b0;
      entry_close <= 1'b0;
    end else begin
      entry_push  <= running && row_best.valid;
      entry_close <= at_end;
    end
  end

  always_ff @(posedge clk) begin
    entry.parity <= in_pass[0] ^ beyond;
    entry.h <= row_best.h;
    entry.step <= row_best.step[BAND_STEP_W-1:0];
    entry.pe <= row_pe;
    entry_pass <= beyond ? in_pass + 1'b1 : in_pass;
    entry_end_h <= row_best.end_h;
  end

  // H of cell (Nq-1, Nt-1), handed with the row best of row Nq-1
  score_t end_latch;
  always_ff @(posedge clk) begin
    if (state == ZD_SETUP) begin
      end_latch <= SCORE_NEG_INF;
    end else if (entry_push && last_in_core && entry_pass == last_pass && entry.pe == last_pe) begin
      end_latch <= entry_end_h;
    end
  end

  // pass ends seen on the stream and not yet summarized
  logic [1:0] closes;
  logic       close;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      closes <= '0;
    end else begin
      closes <= closes + 2'(entry_close) - 2'(close);
    end
  end

  // row queue, emptied with the summaries by an abort or a start
  logic                               queue_push;
  logic                               sum_push;
  logic                               queue_ready;
  logic                               queue_valid;
  logic                               row_pop;
  entry_t                             head;
  logic   [$clog2(QUEUE_DEPTH+1)-1:0] queue_level;
  assign queue_push = entry_push && !flush;
  assign sum_push   = sum_in_valid && !flush;

  msw_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (entry),
      .out_valid(queue_valid),
      .out_ready(row_pop),
      .out_data (head),
      .level    (queue_level)
  );

  // summaries in, two deep
  localparam int SUM_DEPTH = 2;
  logic                                 sum_ready;
  logic                                 sum_valid;
  logic                                 sum_pop;
  zdrop_sum_t                           sum_head;
  logic       [$clog2(SUM_DEPTH+1)-1:0] sum_level;

  msw_fifo #(
      .WIDTH(ZDROP_SUM_W),
      .DEPTH(SUM_DEPTH)
  ) u_sums (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (sum_push),
      .in_ready (sum_ready),
      .in_data  (sum_in),
      .out_valid(sum_valid),
      .out_ready(sum_pop),
      .out_data (sum_head),
      .level    (sum_level)
  );

  // pass in test
  pass_t      run_pass;
  row_num_t   run_base;
  logic       load;
  zdrop_sum_t load_sum;
  logic       drained;
  logic       s1_valid;
  logic       s2_valid;
  logic       s3_valid;
  logic       s4_valid;
  logic       s5_valid;

  assign offset_pass = run_pass;
  assign load = (state == ZD_WAIT) && (run_pass < passes) &&
      ((first_core && run_pass == '0) || sum_valid);
  assign sum_pop = load && !(first_core && run_pass == '0);
  assign row_pop = (state == ZD_ROWS) && queue_valid && (head.parity == run_pass[0]);
  assign drained = !(s1_valid || s2_valid || s3_valid || s4_valid || s5_valid);
  assign close = (state == ZD_ROWS) && (closes != '0) && drained && !sum_out_valid &&
      ((queue_level == '0) || (queue_valid && head.parity != run_pass[0]));

  // the first core starts pass 0 from the empty summary
  always_comb begin
    load_sum = sum_head;
    if (first_core && run_pass == '0) begin
      load_sum = '0;
      load_sum.end_h = SCORE_NEG_INF;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ZD_IDLE;
    end else if (start) begin
      state <= ZD_SETUP;
    end else begin
      case (state)
        ZD_SETUP: state <= ZD_WAIT;
        ZD_WAIT:  if (load) state <= ZD_ROWS;
        ZD_ROWS:  if (close) state <= ZD_WAIT;
        default:  state <= ZD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == ZD_SETUP) begin
      run_pass <= '0;
      run_base <= row_num_t'(group_pos) << PES_LOG2;
    end else if (close) begin
      run_pass <= run_pass + 1'b1;
      run_base <= run_base + pass_rows;
    end
  end

  // stage 1: row number, diagonal and column
  score_t   s1_h;
  row_num_t s1_row;
  diag_t    s1_diag;
  tlen_t    s1_col;
  logic     s1_skip;
  logic     s1_last;
  row_num_t head_row;
  diag_t    head_diag;
  assign head_row  = {run_base[ROW_W-1:PES_LOG2], head.pe};
  assign head_diag = diag_t'(offset_lo) + diag_t'({1'b0, head.step});

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s1_valid <= 1'b0;
    else s1_valid <= row_pop;
  end

  always_ff @(posedge clk) begin
    s1_h    <= head.h;
    s1_row  <= head_row;
    s1_diag <= head_diag;
    s1_col  <= tlen_t'(diag_t'(head_row) + head_diag);
    s1_skip <= (head.h == SCORE_NEG_INF) || (head_row >= row_num_t'(query_len));
    s1_last <= head_row == row_num_t'(last_row);
  end

  // stage 2: skip test and running best, the row keeping the best it is tested against
  cell_t    best_cell;
  diag_t    best_diag;
  logic     candidate;
  logic     replace;
  logic     s2_tested;
  row_num_t s2_row;
  score_t   s2_h;
  diag_t    s2_diag;
  cell_t    s2_best;
  diag_t    s2_best_diag;
  assign candidate = s1_valid && !s1_skip;
  assign replace   = candidate && (!best_cell.found || $signed(s1_h) > $signed(best_cell.h));

  always_ff @(posedge clk) begin
    if (load) begin
      best_cell.found <= load_sum.best_found;
      best_cell.h     <= load_sum.best_h;
      best_cell.row   <= row_num_t'(load_sum.best_row);
      best_cell.col   <= load_sum.best_col;
      best_diag       <= diag_t'({1'b0, load_sum.best_col}) - diag_t'({1'b0, load_sum.best_row});
    end else if (replace) begin
      best_cell.found <= 1'b1;
      best_cell.h     <= s1_h;
      best_cell.row   <= s1_row;
      best_cell.col   <= s1_col;
      best_diag       <= s1_diag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_tested    <= candidate && !replace;
    s2_row       <= s1_row;
    s2_h         <= s1_h;
    s2_diag      <= s1_diag;
    s2_best      <= best_cell;
    s2_best_diag <= best_diag;
  end

  // end entry of row Nq-1, taken whether or not the job has dropped
  logic   end_found;
  score_t end_h;
  tlen_t  end_col;
  score_t row_end_h;
  assign row_end_h = global_mode ? end_latch : s1_h;

  always_ff @(posedge clk) begin
    if (load) begin
      end_found <= load_sum.end_found;
      end_h     <= load_sum.end_h;
      end_col   <= load_sum.end_col;
    end else if (s1_valid && s1_last) begin
      end_h <= row_end_h;
      if (row_end_h == SCORE_NEG_INF) end_col <= '0;
      else end_col <= global_mode ? last_col : s1_col;
    end
  end

  // stage 3: distance of the diagonals, H_B - H_r - Z
  logic                         s3_tested;
  row_num_t                     s3_row;
  cell_t                        s3_best;
  logic        [DISTANCE_W-1:0] s3_distance;
  logic signed [   SLACK_W-1:0] s3_slack;
  diag_t                        diag_gap;
  assign diag_gap = s2_diag - s2_best_diag;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_tested <= s2_tested;
    s3_row <= s2_row;
    s3_best <= s2_best;
    s3_distance <= DISTANCE_W'(diag_gap[DIAG_W-1] ? -diag_gap : diag_gap);
    s3_slack <= SLACK_W'($signed(
        s2_best.h
    )) - SLACK_W'($signed(
        s2_h
    )) - $signed(
        {{(SLACK_W - ZDROP_W) {1'b0}}, zdrop}
    );
  end

  // stages 4 and 5: e times the distance, a byte of the distance at a time
  logic                               s4_tested;
  row_num_t                           s4_row;
  cell_t                              s4_best;
  logic signed [         SLACK_W-1:0] s4_slack;
  logic        [PENALTY_W+HALF_W-1:0] s4_low;
  logic        [PENALTY_W+HALF_W-1:0] s4_high;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    s4_tested <= s3_tested;
    s4_row    <= s3_row;
    s4_best   <= s3_best;
    s4_slack  <= s3_slack;
    s4_low    <= gap_extend * s3_distance[HALF_W-1:0];
    s4_high   <= gap_extend * s3_distance[DISTANCE_W-1:HALF_W];
  end

  logic                        s5_tested;
  row_num_t                    s5_row;
  cell_t                       s5_best;
  logic signed [  SLACK_W-1:0] s5_slack;
  logic        [PRODUCT_W-1:0] s5_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s5_valid <= 1'b0;
    else s5_valid <= s4_valid;
  end

  always_ff @(posedge clk) begin
    s5_tested  <= s4_tested;
    s5_row     <= s4_row;
    s5_best    <= s4_best;
    s5_slack   <= s4_slack;
    s5_product <= PRODUCT_W'(s4_low) + (PRODUCT_W'(s4_high) << HALF_W);
  end

  // stage 6: the test, and the first drop row with the best it was tested against
  logic dropped;
  row_num_t drop_row;
  cell_t drop_best;
  logic drops;
  assign drops = s5_valid && s5_tested && !dropped && (TEST_W'(s5_slack) > $signed(
      {2'b00, s5_product}
  ));

  always_ff @(posedge clk) begin
    if (load) begin
      dropped         <= load_sum.dropped;
      drop_row        <= row_num_t'(load_sum.drop_row);
      drop_best.found <= load_sum.best_found;
      drop_best.h     <= load_sum.best_h;
      drop_best.row   <= row_num_t'(load_sum.best_row);
      drop_best.col   <= load_sum.best_col;
    end else if (drops) begin
      dropped   <= 1'b1;
      drop_row  <= s5_row;
      drop_best <= s5_best;
    end
  end

  // summary out
  cell_t final_best;
  assign final_best = dropped ? drop_best : best_cell;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_out_valid <= 1'b0;
    end else if (close) begin
      sum_out_valid <= 1'b1;
    end else if (sum_out_ready) begin
      sum_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      sum_out.pass       <= run_pass;
      sum_out.end_found  <= end_found || (last_in_core && run_pass == last_pass);
      sum_out.end_h      <= end_h;
      sum_out.end_col    <= end_col;
      sum_out.dropped    <= dropped;
      sum_out.drop_row   <= qlen_t'(drop_row);
      sum_out.best_found <= final_best.found;
      sum_out.best_h     <= final_best.h;
      sum_out.best_row   <= qlen_t'(final_best.row);
      sum_out.best_col   <= final_best.col;
    end
  end

  assign busy = entry_push || (closes != '0) || (queue_level != '0) || !drained || sum_out_valid;

  logic unused_bits;
  assign unused_bits = ^{row_best.step[BAND_W_W-1:BAND_STEP_W], sum_ready, queue_ready, sum_level, load_sum.pass,
                         drop_row[ROW_W-1], final_best.row[ROW_W-1]};

endmodule
